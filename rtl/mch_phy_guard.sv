// Recovery guard of one subchannel. Every driven command raises a counter to
// its slot plus the largest distance that its type demands from any later
// command, and the counter drops by one cycle of DRAM clocks per cycle. The
// recovery drives its next step only once the counter is down to zero, which
// is conservative across banks but needs no per-bank state.
module mch_phy_guard
  import mch_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  mch_timing_cfg_t             regs_guard_timing_i,
    input  logic                        regs_guard_retime_i,
    input  mch_sched_cmd_t  [      1:0] seq_guard_cmd_i,
    output logic                        guard_seq_clear_o,
    output logic                        guard_seq_settle_o,
    output logic            [NCK_W-1:0] guard_seq_act_gap_o
);

  localparam int Q_W = NCK_W + 2;
  localparam logic [Q_W-1:0] SLOT_CLOCKS = Q_W'(SLOTS_PER_CYCLE);

  logic [  Q_W-1:0] act_q;
  logic [  Q_W-1:0] read_q;
  logic [  Q_W-1:0] write_q;
  logic [  Q_W-1:0] precharge_q;
  logic [  Q_W-1:0] refresh_all_q;
  logic [  Q_W-1:0] refresh_same_q;
  logic [  Q_W-1:0] mode_q;
  logic [NCK_W-1:0] act_gap_q;
  logic [  Q_W-1:0] count_q;

  logic [  Q_W-1:0] act_q_next;
  logic [  Q_W-1:0] read_q_next;
  logic [  Q_W-1:0] write_q_next;
  logic [  Q_W-1:0] refresh_same_q_next;
  logic [  Q_W-1:0] mode_q_next;
  logic [  Q_W-1:0] act_spacing;
  logic [  Q_W-1:0] faw_quarter;
  logic [  Q_W-1:0] count_next;

  function automatic logic [Q_W-1:0] largest(input logic [Q_W-1:0] a, input logic [Q_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic [Q_W-1:0] nck(input logic [NCK_W-1:0] value);
    return Q_W'(value);
  endfunction

  // A WR's distance sums three terms, so its parts are registered first and
  // it follows a register write one cycle after the others
  logic [Q_W-1:0] write_after_q;
  logic [Q_W-1:0] write_latency_q;
  logic [Q_W-1:0] write_column_q;
  logic [Q_W-1:0] write_after_next;
  logic [Q_W-1:0] write_column_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_after_q   <= '0;
      write_latency_q <= '0;
      write_column_q  <= '0;
    end else begin
      write_after_q   <= write_after_next;
      write_latency_q <= nck(regs_guard_timing_i.t_cwl);
      write_column_q  <= write_column_next;
    end
  end

  // Distance per command type, registered from the timing registers
  always_comb begin
    act_q_next = largest(
      largest(
        nck(regs_guard_timing_i.t_ras), nck(regs_guard_timing_i.t_rc)
      ),
      largest(
        nck(regs_guard_timing_i.t_rcd), nck(regs_guard_timing_i.t_faw))
    );
    act_q_next = largest(
        act_q_next, largest(nck(regs_guard_timing_i.t_rrd_s), nck(regs_guard_timing_i.t_rrd_l)));

    read_q_next = largest(
      largest(
        nck(regs_guard_timing_i.t_rtp), nck(regs_guard_timing_i.t_rtw)
      ),
      largest(
        nck(regs_guard_timing_i.t_ccd_s), nck(regs_guard_timing_i.t_ccd_l))
    );

    write_after_next = largest(
      largest(
        nck(regs_guard_timing_i.t_wr), nck(regs_guard_timing_i.t_wtr_l)
      ),
      nck(
        regs_guard_timing_i.t_wtr_s)
    ) + Q_W'(BEATS_PER_CYCLE);
    write_column_next =
        largest(nck(regs_guard_timing_i.t_ccd_s), nck(regs_guard_timing_i.t_ccd_l_wr));
    write_q_next = largest(write_after_q + write_latency_q, write_column_q);

    refresh_same_q_next =
        largest(nck(regs_guard_timing_i.t_rfcsb), nck(regs_guard_timing_i.t_refsbrd));
    mode_q_next = largest(nck(regs_guard_timing_i.t_mrd), nck(regs_guard_timing_i.t_mrw));

    // Reopening ACTs are spaced by tRRD and a quarter of tFAW, in whole cycles
    faw_quarter = (nck(regs_guard_timing_i.t_faw) + Q_W'(3)) >> 2;
    act_spacing = largest(
        largest(nck(regs_guard_timing_i.t_rrd_s), nck(regs_guard_timing_i.t_rrd_l)), faw_quarter);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_q          <= '0;
      read_q         <= '0;
      write_q        <= '0;
      precharge_q    <= '0;
      refresh_all_q  <= '0;
      refresh_same_q <= '0;
      mode_q         <= '0;
      act_gap_q      <= '0;
    end else begin
      act_q          <= act_q_next;
      read_q         <= read_q_next;
      write_q        <= write_q_next;
      precharge_q    <= nck(regs_guard_timing_i.t_rp);
      refresh_all_q  <= nck(regs_guard_timing_i.t_rfc);
      refresh_same_q <= refresh_same_q_next;
      mode_q         <= mode_q_next;
      act_gap_q      <= NCK_W'((act_spacing + Q_W'(3)) >> 2);
    end
  end

  // Whether a command of each type reaches past the next cycle from each
  // slot (distance + slot > 4). These come from the distance registers alone,
  // so they are ready long before a lane picks one.
  function automatic logic [SLOTS_PER_CYCLE-1:0] past(input logic [Q_W-1:0] distance);
    logic [SLOTS_PER_CYCLE-1:0] reaches;
    for (int k = 0; k < SLOTS_PER_CYCLE; k++) begin
      reaches[k] = distance > (SLOT_CLOCKS - Q_W'(k));
    end
    return reaches;
  endfunction

  // Lane stage. Each driven lane's distance, slot and reach flag wait in
  // registers, and the reach itself is worked out in the next cycle, to keep
  // the recovery's lane choice and the arithmetic out of one path.
  logic [1:0]                 lane_past_q;
  logic [1:0][       Q_W-1:0] lane_distance_q;
  logic [1:0][SLOT_IDX_W-1:0] lane_slot_q;
  logic [1:0][       Q_W-1:0] lane_reach;

  for (genvar i = 0; i < 2; i++) begin : g_lane
    logic [            Q_W-1:0] distance;
    logic [SLOTS_PER_CYCLE-1:0] reaches;

    always_comb begin
      unique case (seq_guard_cmd_i[i].cmd.cmd)
        CMD_ACT: begin
          distance = act_q;
          reaches  = past(act_q);
        end
        CMD_RD: begin
          distance = read_q;
          reaches  = past(read_q);
        end
        CMD_WR: begin
          distance = write_q;
          reaches  = past(write_q);
        end
        CMD_PRE, CMD_PREAB, CMD_PRESB: begin
          distance = precharge_q;
          reaches  = past(precharge_q);
        end
        CMD_REFAB, CMD_RFMAB: begin
          distance = refresh_all_q;
          reaches  = past(refresh_all_q);
        end
        CMD_REFSB, CMD_RFMSB: begin
          distance = refresh_same_q;
          reaches  = past(refresh_same_q);
        end
        CMD_MRW: begin
          distance = mode_q;
          reaches  = past(mode_q);
        end
        default: begin
          distance = '0;
          reaches  = '0;
        end
      endcase
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_past_q[i]     <= 1'b0;
        lane_distance_q[i] <= '0;
        lane_slot_q[i]     <= '0;
      end else begin
        lane_past_q[i]     <= seq_guard_cmd_i[i].valid && reaches[seq_guard_cmd_i[i].slot];
        lane_distance_q[i] <= distance;
        lane_slot_q[i]     <= seq_guard_cmd_i[i].slot;
      end
    end

    // Reach in DRAM clocks past slot 0 of the cycle after the lane's
    assign lane_reach[i] = lane_past_q[i] ?
        lane_distance_q[i] + Q_W'(lane_slot_q[i]) - SLOT_CLOCKS : '0;
  end

  // Guard count. A lane joins the count a cycle after it was driven.
  assign count_next = largest(count_q, largest(lane_reach[0], lane_reach[1]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (count_next != '0) begin
      count_q <= (count_next > SLOT_CLOCKS) ? count_next - SLOT_CLOCKS : '0;
    end
  end

  // Timing write settle
  // The count holds what is left of distances in force when their commands
  // were driven, so a raised value would not reach it. After a timing write
  // in cycle t we wait until the distance registers hold the new values, the
  // WR's last in t + 4, register the largest of them, and in t + 5 start a
  // count of our own from it, as if a command of every type had been driven
  // at slot 3 of t + 5. Every command driven before the write was on the DFI
  // by t + 1. The maximum is registered and the count kept apart from
  // count_q, because the seven-way compare and the count's own arithmetic
  // did not fit in one cycle.
  localparam logic [2:0] SETTLE_LOAD_CYCLES = 3'd5;
  localparam logic [Q_W-1:0] LAST_SLOT = Q_W'(SLOTS_PER_CYCLE - 1);

  logic [      2:0] settle_wait_q;
  logic [  Q_W-1:0] settle_distance_q;
  logic [  Q_W-1:0] settle_count_q;
  logic [  Q_W-1:0] settle_reach;
  logic             settle_q;
  logic             settle_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_wait_q <= '0;
    end else if (regs_guard_retime_i) begin
      settle_wait_q <= SETTLE_LOAD_CYCLES;
    end else if (settle_wait_q != '0) begin
      settle_wait_q <= settle_wait_q - 3'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_distance_q <= '0;
    end else if (settle_wait_q != '0) begin
      settle_distance_q <= largest(
          largest(largest(act_q, read_q), largest(write_q, precharge_q)),
          largest(largest(refresh_all_q, refresh_same_q), mode_q));
    end
  end

  assign settle_reach = (settle_distance_q + LAST_SLOT > SLOT_CLOCKS) ?
      settle_distance_q + LAST_SLOT - SLOT_CLOCKS : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_count_q <= '0;
    end else if (settle_wait_q == 3'd1) begin
      settle_count_q <= settle_reach;
    end else if (settle_count_q != '0) begin
      settle_count_q <= (settle_count_q > SLOT_CLOCKS) ? settle_count_q - SLOT_CLOCKS : '0;
    end
  end

  // Settle flag, high while the wait or the count is not zero. It is
  // registered from their next values, so the clear gains only one flop
  // input on the recovery's decision path.
  always_comb begin
    if (regs_guard_retime_i || (settle_wait_q > 3'd1)) begin
      settle_next = 1'b1;
    end else if (settle_wait_q == 3'd1) begin
      settle_next = settle_reach != '0;
    end else begin
      settle_next = settle_count_q > SLOT_CLOCKS;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= 1'b0;
    end else begin
      settle_q <= settle_next;
    end
  end

  assign guard_seq_clear_o   = (count_q == '0) && (lane_past_q == '0) && !settle_q;
  assign guard_seq_settle_o  = settle_q;
  assign guard_seq_act_gap_o = act_gap_q;

endmodule
