// Scheduler assertions, with DRAM timing recomputed from the commands placed
module mch_scheduler_chk
  import mch_pkg::*;
#(
    parameter int QUEUE_DEPTH = 32
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input mch_timing_cfg_t                                  regs_sched_timing_i,
    input logic                                             phy_sched_init_done_i,
    input logic                                             phy_sched_hold_i,
    input logic                                             phy_sched_stall_i,
    input mch_sched_cand_t [QUEUE_DEPTH-1:0]                queue_sched_rd_cand_i,
    input mch_sched_cand_t [QUEUE_DEPTH-1:0]                queue_sched_wr_cand_i,
    input mch_sched_cand_t [QUEUE_DEPTH-1:0]                queue_sched_mrd_cand_i,
    input logic            [QUEUE_DEPTH-1:0][NUM_BANKS-1:0] queue_sched_rd_bank_sel_i,
    input logic            [QUEUE_DEPTH-1:0][NUM_BANKS-1:0] queue_sched_wr_bank_sel_i,
    input logic            [  RET_SLOTS-1:0]                rdp_sched_ret_free_i,
    input mch_ref_req_t                                     ref_sched_req_i,
    input logic                                             sched_ref_done_o,
    input mch_hot_rows_t                                    rh_sched_hot_i,
    input logic                                             rh_sched_hot_full_i,
    input logic            [  NUM_BANKS-1:0]                ref_sched_act_block_i,
    input mch_col_issue_t                                   sched_queue_issue_o,
    input mch_sched_cmd_t  [            1:0]                sched_phy_cmd_o,
    input logic                                             sched_phy_act_scrub_o
);

  localparam int GROUPS = 1 << BG_W;
  localparam int BANKS_PER_GROUP = 1 << BANK_W;
  localparam int WINDOW = 4;
  localparam int INDEX_SPAN = 1 << QIDX_W;
  localparam longint BURST_CLOCKS = 64'(BEATS_PER_BURST) / 2;

  // Clock of a command: four per cycle plus its slot. History starts far
  // enough in the past that the first command meets every constraint.
  localparam longint ORIGIN = 64'd100000;

  longint cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= ORIGIN;
    end else begin
      cycle_q <= cycle_q + 1;
    end
  end

  // DRAM history
  longint                 last_act   [      NUM_BANKS];
  longint                 last_pre   [      NUM_BANKS];
  longint                 last_rd    [      NUM_BANKS];
  longint                 last_wr    [      NUM_BANKS];
  longint                 group_rd   [         GROUPS];
  longint                 group_wr   [         GROUPS];
  longint                 group_act  [         GROUPS];
  longint                 act_window [         WINDOW];
  longint                 last_refab;
  longint                 last_refsb;
  longint                 bank_refsb [BANKS_PER_GROUP];
  longint                 last_mrw;
  logic   [NUM_BANKS-1:0] open_q;

  function automatic longint delay(logic [NCK_W-1:0] value);
    return longint'(value);
  endfunction

  function automatic longint latest(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic covers(mch_cmd_e command, logic [BG_W-1:0] group,
                                  logic [BANK_W-1:0] bank, logic [BANK_ID_W-1:0] b);
    unique case (command)
      CMD_PREAB, CMD_REFAB, CMD_RFMAB: return 1'b1;
      CMD_PRESB, CMD_REFSB, CMD_RFMSB: return b[BANK_W-1:0] == bank;
      CMD_NOP: return 1'b0;
      default: return b == {group, bank};
    endcase
  endfunction

  function automatic longint precharge_ready(logic [BANK_ID_W-1:0] b);
    longint t;
    t = last_act[b] + delay(regs_sched_timing_i.t_ras);
    t = latest(t, last_rd[b] + delay(regs_sched_timing_i.t_rtp));
    t = latest(
        t,
        last_wr[b] + delay(
            regs_sched_timing_i.t_cwl
        ) + BURST_CLOCKS + delay(
            regs_sched_timing_i.t_wr)
    );
    return t;
  endfunction

  function automatic longint earliest(mch_cmd_e kind, logic [BG_W-1:0] group,
                                      logic [BANK_W-1:0] bank);
    longint t;
    int b;
    int g;
    b = int'({group, bank});
    g = int'(group);
    t = last_mrw + delay(regs_sched_timing_i.t_mrd);
    unique case (kind)
      CMD_ACT: begin
        t = latest(t, last_pre[b] + delay(regs_sched_timing_i.t_rp));
        t = latest(t, last_act[b] + delay(regs_sched_timing_i.t_rc));
        for (int h = 0; h < GROUPS; h++) begin
          t = latest(
              t,
              group_act[h] + delay(
                  (h == g) ? regs_sched_timing_i.t_rrd_l : regs_sched_timing_i.t_rrd_s)
          );
        end
        t = latest(t, act_window[WINDOW-1] + delay(regs_sched_timing_i.t_faw));
        t = latest(t, last_refab + delay(regs_sched_timing_i.t_rfc));
        t = latest(t, bank_refsb[b%BANKS_PER_GROUP] + delay(regs_sched_timing_i.t_rfcsb));
        t = latest(t, last_refsb + delay(regs_sched_timing_i.t_refsbrd));
      end
      CMD_RD: begin
        t = latest(t, last_act[b] + delay(regs_sched_timing_i.t_rcd));
        for (int h = 0; h < GROUPS; h++) begin
          t = latest(
              t,
              group_rd[h] + delay(
                  (h == g) ? regs_sched_timing_i.t_ccd_l : regs_sched_timing_i.t_ccd_s)
          );
          t = latest(
              t,
              group_wr[h] + delay(
                  regs_sched_timing_i.t_cwl
              ) + BURST_CLOCKS + delay(
                  (h == g) ? regs_sched_timing_i.t_wtr_l : regs_sched_timing_i.t_wtr_s)
          );
        end
      end
      CMD_WR: begin
        t = latest(t, last_act[b] + delay(regs_sched_timing_i.t_rcd));
        for (int h = 0; h < GROUPS; h++) begin
          t = latest(
              t,
              group_wr[h] + delay(
                  (h == g) ? regs_sched_timing_i.t_ccd_l_wr : regs_sched_timing_i.t_ccd_s)
          );
          t = latest(t, group_rd[h] + delay(regs_sched_timing_i.t_rtw));
        end
      end
      CMD_PRE, CMD_PREAB, CMD_PRESB: begin
        for (int c = 0; c < NUM_BANKS; c++) begin
          if (covers(kind, group, bank, BANK_ID_W'(c))) begin
            t = latest(t, precharge_ready(BANK_ID_W'(c)));
          end
        end
      end
      CMD_REFAB, CMD_RFMAB, CMD_REFSB, CMD_RFMSB: begin
        for (int c = 0; c < NUM_BANKS; c++) begin
          if (covers(kind, group, bank, BANK_ID_W'(c))) begin
            t = latest(t, last_pre[c] + delay(regs_sched_timing_i.t_rp));
            t = latest(t, bank_refsb[c%BANKS_PER_GROUP] + delay(regs_sched_timing_i.t_rfcsb));
          end
        end
        t = latest(t, last_refab + delay(regs_sched_timing_i.t_rfc));
        if (kind inside {CMD_REFSB, CMD_RFMSB}) begin
          t = latest(t, last_refsb + delay(regs_sched_timing_i.t_refsbrd));
        end
      end
      CMD_MRW: begin
        t = latest(
            last_mrw + delay(
                regs_sched_timing_i.t_mrw
            ),
            last_refab + delay(
                regs_sched_timing_i.t_rfc)
        );
      end
      default: ;
    endcase
    return t;
  endfunction

  // Bank state a command needs
  function automatic logic state_ok(mch_cmd_e kind, logic [BG_W-1:0] group,
                                    logic [BANK_W-1:0] bank);
    logic ok;
    ok = 1'b1;
    for (int c = 0; c < NUM_BANKS; c++) begin
      if (covers(kind, group, bank, BANK_ID_W'(c))) begin
        unique case (kind)
          CMD_ACT: ok &= !open_q[c];
          CMD_RD, CMD_WR: ok &= open_q[c];
          CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB: ok &= !open_q[c];
          default: ;
        endcase
      end
    end
    return ok;
  endfunction

  mch_sched_cmd_t col;
  mch_sched_cmd_t other;
  longint         col_time;
  longint         other_time;
  longint         col_earliest;
  longint         other_earliest;
  logic           col_state_ok;
  logic           other_state_ok;

  logic           unused_fields;
  assign unused_fields = ^{regs_sched_timing_i.t_cl, regs_sched_timing_i.t_refi, other.src,
                           other.index, other.ret_slot};

  assign col = sched_phy_cmd_o[0];
  assign other = sched_phy_cmd_o[1];
  assign col_time = 4 * cycle_q + longint'(col.slot);
  assign other_time = 4 * cycle_q + longint'(other.slot);

  always_comb begin
    col_earliest   = earliest(col.cmd.cmd, col.cmd.bg, col.cmd.bank);
    other_earliest = earliest(other.cmd.cmd, other.cmd.bg, other.cmd.bank);
    col_state_ok   = state_ok(col.cmd.cmd, col.cmd.bg, col.cmd.bank);
    other_state_ok = state_ok(other.cmd.cmd, other.cmd.bg, other.cmd.bank);
  end

  // History update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        last_act[b] <= 0;
        last_pre[b] <= 0;
        last_rd[b]  <= 0;
        last_wr[b]  <= 0;
      end
      for (int g = 0; g < GROUPS; g++) begin
        group_rd[g]  <= 0;
        group_wr[g]  <= 0;
        group_act[g] <= 0;
      end
      for (int w = 0; w < WINDOW; w++) begin
        act_window[w] <= 0;
      end
      for (int k = 0; k < BANKS_PER_GROUP; k++) begin
        bank_refsb[k] <= 0;
      end
      last_refab <= 0;
      last_refsb <= 0;
      last_mrw   <= 0;
      open_q     <= '0;
    end else begin
      if (col.valid) begin
        unique case (col.cmd.cmd)
          CMD_RD: begin
            last_rd[{col.cmd.bg, col.cmd.bank}] <= col_time;
            group_rd[col.cmd.bg] <= col_time;
          end
          CMD_WR: begin
            last_wr[{col.cmd.bg, col.cmd.bank}] <= col_time;
            group_wr[col.cmd.bg] <= col_time;
          end
          CMD_PRE: begin
            last_pre[{col.cmd.bg, col.cmd.bank}] <= col_time;
            open_q[{col.cmd.bg, col.cmd.bank}]   <= 1'b0;
          end
          default: ;
        endcase
      end
      if (other.valid) begin
        unique case (other.cmd.cmd)
          CMD_ACT: begin
            last_act[{other.cmd.bg, other.cmd.bank}] <= other_time;
            open_q[{other.cmd.bg, other.cmd.bank}] <= 1'b1;
            group_act[other.cmd.bg] <= other_time;
            act_window[0] <= other_time;
            for (int w = 1; w < WINDOW; w++) begin
              act_window[w] <= act_window[w-1];
            end
          end
          CMD_PRE, CMD_PREAB, CMD_PRESB: begin
            for (int c = 0; c < NUM_BANKS; c++) begin
              if (covers(other.cmd.cmd, other.cmd.bg, other.cmd.bank, BANK_ID_W'(c))) begin
                last_pre[c] <= other_time;
                open_q[c]   <= 1'b0;
              end
            end
          end
          CMD_REFAB, CMD_RFMAB: last_refab <= other_time;
          CMD_REFSB, CMD_RFMSB: begin
            last_refsb <= other_time;
            bank_refsb[other.cmd.bank] <= other_time;
          end
          CMD_MRW: last_mrw <= other_time;
          default: ;
        endcase
      end
      if (!phy_sched_init_done_i || phy_sched_hold_i) begin
        open_q <= '0;
      end
    end
  end

  // No command before its legal clock
  a_col_timing :
  assert property (@(posedge clk) disable iff (!rst_n) col.valid |-> col_time >= col_earliest)
  else
    $error("column command %0d at clock %0d, legal from %0d", col.cmd.cmd, col_time, col_earliest);

  a_other_timing :
  assert property (@(posedge clk) disable iff (!rst_n) other.valid |-> other_time >= other_earliest)
  else
    $error("command %0d at clock %0d, legal from %0d", other.cmd.cmd, other_time, other_earliest);

  a_col_bank_state :
  assert property (@(posedge clk) disable iff (!rst_n) col.valid |-> col_state_ok);

  a_other_bank_state :
  assert property (@(posedge clk) disable iff (!rst_n) other.valid |-> other_state_ok);

  // Command positions and slots
  // The column lane holds a RD or a WR, or a PRE beside an ACT or alone. So
  // there is at most one ACT and one PRE per cycle.
  logic col_column;
  logic col_pair_pre;
  logic other_two_slot;
  logic [SLOTS_PER_CYCLE-1:0] col_slots_used;
  logic [SLOTS_PER_CYCLE-1:0] other_slots_used;

  assign col_column       = col.valid && (col.cmd.cmd inside {CMD_RD, CMD_WR});
  assign col_pair_pre     = col.valid && (col.cmd.cmd == CMD_PRE);
  assign other_two_slot   = other.cmd.cmd inside {CMD_ACT, CMD_MRW};
  assign col_slots_used   = (col_pair_pre ? 4'b0001 : 4'b0011) << col.slot;
  assign other_slots_used = (other_two_slot ? 4'b0011 : 4'b0001) << other.slot;

  a_col_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    col.valid |-> col_pair_pre || (col_column && (col.slot <= 2'd2)));

  a_pair_has_act :
  assert property (@(posedge clk) disable iff (!rst_n)
    col_pair_pre |-> !other.valid || (other.cmd.cmd == CMD_ACT));

  a_pair_names_no_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    col_pair_pre |-> (col.src == SRC_NONE) && (col.index == '0) && (col.ret_slot == '0));

  a_other_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    other.valid |-> !(other.cmd.cmd inside {CMD_NOP, CMD_RD, CMD_WR})
                    && (!other_two_slot || (other.slot <= 2'd2)));

  // A scrub mark goes only with an ACT to the line of the scrub entry, the
  // last write queue entry, whose address holds while it waits
  a_scrub_act_of_scrub_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_phy_act_scrub_o |-> other.valid && (other.cmd.cmd == CMD_ACT) && (other.host == '0)
                              && ({other.cmd.bg, other.cmd.bank, other.cmd.row} == $past(
      {
        queue_sched_wr_cand_i[QUEUE_DEPTH-1].dram.bg,
        queue_sched_wr_cand_i[QUEUE_DEPTH-1].dram.bank,
        queue_sched_wr_cand_i[QUEUE_DEPTH-1].dram.row
      }
  )));

  a_slots_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n)
    col.valid && other.valid |-> (col_slots_used & other_slots_used) == '0);

  a_banks_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) col.valid && other.valid |-> !covers(
      other.cmd.cmd, other.cmd.bg, other.cmd.bank, {col.cmd.bg, col.cmd.bank}
  ));

  a_stall_places_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      phy_sched_stall_i
  ) |-> !col.valid && !other.valid);

  a_held_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) col.valid || other.valid |-> $past(
      phy_sched_init_done_i && !phy_sched_hold_i, 2
  ));

  // Bank copies of the queues
  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_bank_sel
    a_rd_bank_sel_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
      queue_sched_rd_cand_i[i].ready
      |-> queue_sched_rd_bank_sel_i[i]
          == (NUM_BANKS'(1) << {queue_sched_rd_cand_i[i].dram.bg, queue_sched_rd_cand_i[i].dram.bank}));

    a_wr_bank_sel_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
      queue_sched_wr_cand_i[i].ready || queue_sched_mrd_cand_i[i].ready
      |-> queue_sched_wr_bank_sel_i[i]
          == (NUM_BANKS'(1) << {queue_sched_wr_cand_i[i].dram.bg, queue_sched_wr_cand_i[i].dram.bank}));
  end

  // Issue
  a_issue_matches_col :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sched_queue_issue_o.valid == col_column)
    && (!col_column || ((sched_queue_issue_o.src == col.src)
                       && (sched_queue_issue_o.index == col.index)
                       && (sched_queue_issue_o.ret_slot == col.ret_slot))));

  a_issue_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    col_column |-> ((col.cmd.cmd == CMD_WR) == (col.src == SRC_WQ_WR))
                  && (col.src != SRC_NONE) && (int'(col.index) < QUEUE_DEPTH));

  // Each issue needs a ready entry, and one issue per readiness. The ready
  // flag falls only in the cycle after an issue and is seen two cycles late,
  // so an issue in the two cycles before counts as well.
  logic [INDEX_SPAN-1:0] rd_ready;
  logic [INDEX_SPAN-1:0] wr_ready;
  logic [INDEX_SPAN-1:0] mrd_ready;
  logic [INDEX_SPAN-1:0] rd_issued_q;
  logic [INDEX_SPAN-1:0] wr_issued_q;
  logic [INDEX_SPAN-1:0] mrd_issued_q;
  logic [INDEX_SPAN-1:0] rd_ready_d1;
  logic [INDEX_SPAN-1:0] wr_ready_d1;
  logic [INDEX_SPAN-1:0] mrd_ready_d1;
  logic [INDEX_SPAN-1:0] rd_ready_d2;
  logic [INDEX_SPAN-1:0] wr_ready_d2;
  logic [INDEX_SPAN-1:0] mrd_ready_d2;
  logic [INDEX_SPAN-1:0] rd_issue_d1;
  logic [INDEX_SPAN-1:0] wr_issue_d1;
  logic [INDEX_SPAN-1:0] mrd_issue_d1;
  logic [INDEX_SPAN-1:0] rd_issue_d2;
  logic [INDEX_SPAN-1:0] wr_issue_d2;
  logic [INDEX_SPAN-1:0] mrd_issue_d2;
  logic                  issue_ready;
  logic                  issue_repeat;

  // Indices past the queue depth read as never ready
  for (genvar i = 0; i < INDEX_SPAN; i++) begin : g_ready
    if (i < QUEUE_DEPTH) begin : g_entry
      assign rd_ready[i]  = queue_sched_rd_cand_i[i].ready;
      assign wr_ready[i]  = queue_sched_wr_cand_i[i].ready;
      assign mrd_ready[i] = queue_sched_mrd_cand_i[i].ready;
    end else begin : g_none
      assign rd_ready[i]  = 1'b0;
      assign wr_ready[i]  = 1'b0;
      assign mrd_ready[i] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_issued_q  <= '0;
      wr_issued_q  <= '0;
      mrd_issued_q <= '0;
      rd_ready_d1  <= '0;
      wr_ready_d1  <= '0;
      mrd_ready_d1 <= '0;
      rd_ready_d2  <= '0;
      wr_ready_d2  <= '0;
      mrd_ready_d2 <= '0;
      rd_issue_d1  <= '0;
      wr_issue_d1  <= '0;
      mrd_issue_d1 <= '0;
      rd_issue_d2  <= '0;
      wr_issue_d2  <= '0;
      mrd_issue_d2 <= '0;
    end else begin
      rd_issue_d1  <= '0;
      wr_issue_d1  <= '0;
      mrd_issue_d1 <= '0;
      rd_issue_d2  <= rd_issue_d1;
      wr_issue_d2  <= wr_issue_d1;
      mrd_issue_d2 <= mrd_issue_d1;
      rd_ready_d1  <= rd_ready;
      wr_ready_d1  <= wr_ready;
      mrd_ready_d1 <= mrd_ready;
      rd_ready_d2  <= rd_ready_d1;
      wr_ready_d2  <= wr_ready_d1;
      mrd_ready_d2 <= mrd_ready_d1;
      rd_issued_q  <= rd_issued_q & rd_ready;
      wr_issued_q  <= wr_issued_q & wr_ready;
      mrd_issued_q <= mrd_issued_q & mrd_ready;
      if (sched_queue_issue_o.valid) begin
        unique case (sched_queue_issue_o.src)
          SRC_RQ: begin
            rd_issued_q[sched_queue_issue_o.index] <= 1'b1;
            rd_issue_d1[sched_queue_issue_o.index] <= 1'b1;
          end
          SRC_WQ_WR: begin
            wr_issued_q[sched_queue_issue_o.index] <= 1'b1;
            wr_issue_d1[sched_queue_issue_o.index] <= 1'b1;
          end
          SRC_WQ_MRD: begin
            mrd_issued_q[sched_queue_issue_o.index] <= 1'b1;
            mrd_issue_d1[sched_queue_issue_o.index] <= 1'b1;
          end
          default: ;
        endcase
      end
    end
  end

  always_comb begin
    issue_ready  = 1'b0;
    issue_repeat = 1'b0;
    unique case (sched_queue_issue_o.src)
      SRC_RQ: begin
        issue_ready = rd_ready_d2[sched_queue_issue_o.index];
        issue_repeat = rd_issued_q[sched_queue_issue_o.index] || rd_issue_d1[sched_queue_issue_o.index]
                       || rd_issue_d2[sched_queue_issue_o.index];
      end
      SRC_WQ_WR: begin
        issue_ready = wr_ready_d2[sched_queue_issue_o.index];
        issue_repeat = wr_issued_q[sched_queue_issue_o.index] || wr_issue_d1[sched_queue_issue_o.index]
                       || wr_issue_d2[sched_queue_issue_o.index];
      end
      SRC_WQ_MRD: begin
        issue_ready = mrd_ready_d2[sched_queue_issue_o.index];
        issue_repeat = mrd_issued_q[sched_queue_issue_o.index] || mrd_issue_d1[sched_queue_issue_o.index]
                       || mrd_issue_d2[sched_queue_issue_o.index];
      end
      default: ;
    endcase
  end

  a_issue_was_ready :
  assert property (@(posedge clk) disable iff (!rst_n) sched_queue_issue_o.valid |-> issue_ready);

  a_no_duplicate_issue :
  assert property (@(posedge clk) disable iff (!rst_n) sched_queue_issue_o.valid |-> !issue_repeat);

  // Return slots
  logic [RET_SLOTS-1:0] ret_named_q;
  logic [RET_SLOTS-1:0] ret_free_d1;
  logic [RET_SLOTS-1:0] ret_free_d2;
  logic                 read_issue;

  assign read_issue = sched_queue_issue_o.valid && (sched_queue_issue_o.src != SRC_WQ_WR);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_named_q <= '0;
      ret_free_d1 <= '0;
      ret_free_d2 <= '0;
    end else begin
      ret_free_d1 <= rdp_sched_ret_free_i;
      ret_free_d2 <= ret_free_d1;
      ret_named_q <= ret_named_q & ~rdp_sched_ret_free_i;
      if (read_issue) begin
        ret_named_q[sched_queue_issue_o.ret_slot] <= 1'b1;
      end
    end
  end

  a_ret_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_issue |-> ret_free_d1[sched_queue_issue_o.ret_slot]
                   || ret_free_d2[sched_queue_issue_o.ret_slot]);

  a_ret_slot_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_issue |-> !ret_named_q[sched_queue_issue_o.ret_slot]);

  // The read path must take a named slot out of the free set at once
  a_ret_slot_taken :
  assert property (@(posedge clk) disable iff (!rst_n) read_issue |=> !rdp_sched_ret_free_i[$past(
      sched_queue_issue_o.ret_slot
  )]);

  // Refresh
  logic other_refresh;
  logic other_refresh_kind;

  assign other_refresh = other.valid && (other.cmd.cmd inside {CMD_REFAB, CMD_REFSB, CMD_RFMAB,
                                                               CMD_RFMSB});
  assign other_refresh_kind = other.cmd.cmd inside {CMD_PREAB, CMD_PRESB, CMD_REFAB, CMD_REFSB,
                                                    CMD_RFMAB, CMD_RFMSB};

  a_ref_done :
  assert property (@(posedge clk) disable iff (!rst_n) sched_ref_done_o == other_refresh);

  a_ref_requested :
  assert property (@(posedge clk) disable iff (!rst_n) other.valid && other_refresh_kind |-> $past(
      ref_sched_req_i.valid, 2
  ) && ((other.cmd.cmd inside {CMD_PREAB, CMD_REFAB, CMD_RFMAB}) == $past(
      ref_sched_req_i.all_bank, 2
  )) && ((other.cmd.cmd inside {CMD_PREAB, CMD_REFAB, CMD_RFMAB}) || (other.cmd.bank == $past(
      ref_sched_req_i.bank, 2
  ))));

  a_rfm_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
    other.valid && (other.cmd.cmd inside {CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB})
      |-> ((other.cmd.cmd inside {CMD_RFMAB, CMD_RFMSB}) == $past(
      ref_sched_req_i.rfm, 2
  )));

  // Row-hammer holds, two cycles from the inputs to the placement
  function automatic logic hot_match(mch_hot_rows_t hot, mch_dfi_cmd_t command);
    logic found;
    found = 1'b0;
    for (int h = 0; h < RH_HOT_ROWS; h++) begin
      found |= hot[h].valid && (hot[h].bg == command.bg) && (hot[h].bank == command.bank)
               && (hot[h].row == command.row);
    end
    return found;
  endfunction

  logic placed_act;

  assign placed_act = other.valid && (other.cmd.cmd == CMD_ACT);

  a_no_act_to_hot_row :
  assert property (@(posedge clk) disable iff (!rst_n) placed_act |-> !hot_match(
      $past(rh_sched_hot_i, 2), other.cmd
  ))
  else
    $error(
        "ACT placed to hot row %0h of bank group %0d bank %0d",
        other.cmd.row,
        other.cmd.bg,
        other.cmd.bank
    );

  a_no_act_while_hot_full :
  assert property (@(posedge clk) disable iff (!rst_n) placed_act |-> !$past(
      rh_sched_hot_full_i, 2
  ));

  // The bank is taken from the ACT placed now, so it is indexed outside $past
  function automatic logic bank_blocked(logic [NUM_BANKS-1:0] blocked, mch_dfi_cmd_t command);
    return blocked[{command.bg, command.bank}];
  endfunction

  a_no_act_to_blocked_bank :
  assert property (@(posedge clk) disable iff (!rst_n) placed_act |-> !bank_blocked(
      $past(ref_sched_act_block_i, 2), other.cmd
  ));

  // While a refresh is forced, nothing may reopen or keep busy its banks
  function automatic logic closing(mch_ref_req_t request, logic [BANK_W-1:0] bank);
    return request.valid && request.force_now && (request.all_bank || (bank == request.bank));
  endfunction

  a_forced_no_col :
  assert property (@(posedge clk) disable iff (!rst_n) col_column |-> !closing(
      $past(ref_sched_req_i, 2), col.cmd.bank
  ));

  a_forced_no_act :
  assert property (@(posedge clk) disable iff (!rst_n)
    other.valid && (other.cmd.cmd == CMD_ACT) |-> !closing(
      $past(ref_sched_req_i, 2), other.cmd.bank
  ));

  // Aged entries in the order they aged
  // The head is the ready entry of either queue that aged first, and it must
  // be sent within one row miss plus the pipeline. The count starts again
  // while init, a refresh and its tRFC, or, for a read at the head, a full
  // read return buffer hold the scheduler. Entries that aged in the same
  // cycle may go in any order.
  localparam longint HEAD_PIPELINE = 16;

  longint                   rd_aged_at  [QUEUE_DEPTH];
  longint                   wq_aged_at  [QUEUE_DEPTH];
  longint                   rd_stamp    [QUEUE_DEPTH];
  longint                   wq_stamp    [QUEUE_DEPTH];
  logic   [QUEUE_DEPTH-1:0] rd_aged;
  logic   [QUEUE_DEPTH-1:0] wq_aged;
  logic   [QUEUE_DEPTH-1:0] rd_aged_d1;
  logic   [QUEUE_DEPTH-1:0] wq_aged_d1;
  logic   [QUEUE_DEPTH-1:0] rd_waiting;
  logic   [QUEUE_DEPTH-1:0] wq_waiting;
  logic                     head_valid;
  longint                   head_at;
  longint                   head_at_q;
  logic                     head_issued;
  logic                     head_reads;
  logic                     head_held;
  longint                   head_limit;
  longint                   head_wait_q;

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_aged
    assign rd_aged[i] = queue_sched_rd_cand_i[i].aged;
    assign wq_aged[i] = queue_sched_wr_cand_i[i].ready ? queue_sched_wr_cand_i[i].aged
                                                       : queue_sched_mrd_cand_i[i].aged;
    assign rd_waiting[i] = rd_aged[i] && rd_ready[i] && !rd_issued_q[i];
    assign wq_waiting[i] = wq_aged[i] && ((wr_ready[i] && !wr_issued_q[i])
                                          || (mrd_ready[i] && !mrd_issued_q[i]));
    // An entry that ages in this cycle carries the current cycle
    assign rd_stamp[i] = (rd_aged[i] && !rd_aged_d1[i]) ? cycle_q : rd_aged_at[i];
    assign wq_stamp[i] = (wq_aged[i] && !wq_aged_d1[i]) ? cycle_q : wq_aged_at[i];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_aged_d1 <= '0;
      wq_aged_d1 <= '0;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        rd_aged_at[i] <= 0;
        wq_aged_at[i] <= 0;
      end
    end else begin
      rd_aged_d1 <= rd_aged;
      wq_aged_d1 <= wq_aged;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (rd_aged[i] && !rd_aged_d1[i]) begin
          rd_aged_at[i] <= cycle_q;
        end
        if (wq_aged[i] && !wq_aged_d1[i]) begin
          wq_aged_at[i] <= cycle_q;
        end
      end
    end
  end

  always_comb begin
    head_valid = 1'b0;
    head_at    = 0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (rd_waiting[i] && (!head_valid || (rd_stamp[i] < head_at))) begin
        head_valid = 1'b1;
        head_at    = rd_stamp[i];
      end
      if (wq_waiting[i] && (!head_valid || (wq_stamp[i] < head_at))) begin
        head_valid = 1'b1;
        head_at    = wq_stamp[i];
      end
    end
  end

  // Only a head that reads needs a return slot. Entries that aged together
  // count as reading if any of them does.
  always_comb begin
    head_reads = 1'b0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      head_reads |= rd_waiting[i] && (rd_stamp[i] == head_at);
      head_reads |= wq_waiting[i] && !(wr_ready[i] && !wr_issued_q[i]) && (wq_stamp[i] == head_at);
    end
  end

  always_comb begin
    int index;
    index = int'(sched_queue_issue_o.index);
    head_issued = 1'b0;
    if (sched_queue_issue_o.valid && (index < QUEUE_DEPTH)) begin
      if (sched_queue_issue_o.src == SRC_RQ) begin
        head_issued = rd_waiting[index] && (rd_stamp[index] == head_at);
      end else begin
        head_issued = wq_waiting[index] && (wq_stamp[index] == head_at);
      end
    end
  end

  logic   refresh_recovery;
  longint refab_until;
  longint refsb_until;

  assign refab_until = last_refab + delay(regs_sched_timing_i.t_rfc);
  assign refsb_until = last_refsb + delay(regs_sched_timing_i.t_rfcsb);
  assign refresh_recovery = 4 * cycle_q < latest(refab_until, refsb_until);
  // Any row-hammer hold restarts the count, since the head may be the entry
  // that waits for its RFM.
  logic row_hammer_hold;

  always_comb begin
    row_hammer_hold = rh_sched_hot_full_i || (|ref_sched_act_block_i);
    for (int h = 0; h < RH_HOT_ROWS; h++) begin
      row_hammer_hold |= rh_sched_hot_i[h].valid;
    end
  end

  assign head_held = !phy_sched_init_done_i || phy_sched_hold_i || phy_sched_stall_i
                     || ref_sched_req_i.valid
                     || refresh_recovery || (head_reads && (rdp_sched_ret_free_i == '0))
                     || row_hammer_hold;

  // Head bound in nCK
  // A row miss takes its phases one after the other: the PRE, the ACT, tRCD,
  // the turnaround and the column spacing. Within a phase only the longest
  // wait counts, because every command it waits on was placed before the
  // phase began.
  always_comb begin
    longint close_row;
    longint open_row;
    longint act_spacing;
    longint turnaround;
    longint column_spacing;
    longint chain;

    // PRE after the bank's last ACT, RD and WR
    close_row = latest(delay(regs_sched_timing_i.t_ras), delay(regs_sched_timing_i.t_rtp));
    close_row = latest(close_row, delay(regs_sched_timing_i.t_cwl) + BURST_CLOCKS
                                  + delay(regs_sched_timing_i.t_wr));

    // ACT after the PRE and the bank's last ACT. The count restarts tRFCSB
    // after a REFsb, while ACTs to the other bank indexes may wait tREFSBRD.
    open_row = latest(close_row + delay(regs_sched_timing_i.t_rp),
                      delay(regs_sched_timing_i.t_rc));
    open_row = latest(open_row, delay(regs_sched_timing_i.t_refsbrd)
                                - delay(regs_sched_timing_i.t_rfcsb));

    // Other banks may still place ACTs until the head's ACT is legal
    act_spacing = latest(delay(regs_sched_timing_i.t_rrd_s), delay(regs_sched_timing_i.t_rrd_l));
    act_spacing = latest(act_spacing, delay(regs_sched_timing_i.t_faw));

    // One turnaround to the head's kind, counted in full
    turnaround = latest(delay(regs_sched_timing_i.t_rtw),
                        delay(regs_sched_timing_i.t_cwl) + BURST_CLOCKS
                        + latest(delay(regs_sched_timing_i.t_wtr_s),
                                 delay(regs_sched_timing_i.t_wtr_l)));

    // Column commands of other banks may go until the head's is legal
    column_spacing = latest(delay(regs_sched_timing_i.t_ccd_s), delay(regs_sched_timing_i.t_ccd_l));
    column_spacing = latest(column_spacing, delay(regs_sched_timing_i.t_ccd_l_wr));

    chain = open_row + act_spacing + delay(regs_sched_timing_i.t_rcd) + turnaround + column_spacing;
    head_limit = HEAD_PIPELINE + (chain + 3) / 4;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_at_q   <= 0;
      head_wait_q <= 0;
    end else begin
      head_at_q <= head_at;
      if (!head_valid || head_held || head_issued || (head_at != head_at_q)) begin
        head_wait_q <= 0;
      end else begin
        head_wait_q <= head_wait_q + 1;
      end
    end
  end

  a_aged_head_served :
  assert property (@(posedge clk) disable iff (!rst_n) head_wait_q <= head_limit)
  else $error("an aged entry waited %0d cycles at the head, limit %0d", head_wait_q, head_limit);

  // Forced refresh to its REF
  // A forced request closes its banks and places its command once the last
  // ACT, RD or WR to them and any earlier refresh have run out, so it is
  // bounded by T_RFC, T_RAS, the write recovery and T_RP whatever the queues
  // and the return slots hold. Only init, a hold and a stall restart the
  // count, and the stall includes the settle after a timing write.
  localparam longint FORCE_PIPELINE = 8;

  longint force_limit;
  longint force_bound;
  longint force_wait_q;
  logic   force_waiting;
  logic   rfm_waiting_q;
  logic   rfm_displaced;

  assign force_waiting = ref_sched_req_i.valid && ref_sched_req_i.force_now;

  // A refresh forced by the debt goes ahead of a waiting RFM, so the request
  // turns from the RFM to the refresh without dropping. The refresh is counted
  // from the cycle it is first driven, as if it had come alone, and the RFM
  // gets a count of its own when it is asked for again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rfm_waiting_q <= 1'b0;
    end else begin
      rfm_waiting_q <= force_waiting && ref_sched_req_i.rfm;
    end
  end

  assign rfm_displaced = rfm_waiting_q && force_waiting && !ref_sched_req_i.rfm;

  always_comb begin
    longint chain;
    chain = latest(delay(regs_sched_timing_i.t_rfc), delay(regs_sched_timing_i.t_rfcsb));
    chain += delay(regs_sched_timing_i.t_ras) + delay(regs_sched_timing_i.t_rtp);
    chain += delay(regs_sched_timing_i.t_cwl) + BURST_CLOCKS + delay(regs_sched_timing_i.t_wr);
    chain += delay(regs_sched_timing_i.t_rp);
    force_limit = FORCE_PIPELINE + (chain + 3) / 4;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      force_wait_q <= 0;
    end else if (!force_waiting || sched_ref_done_o || !phy_sched_init_done_i || phy_sched_hold_i
                 || phy_sched_stall_i) begin
      force_wait_q <= 0;
    end else if (rfm_displaced) begin
      force_wait_q <= 1;
    end else begin
      force_wait_q <= force_wait_q + 1;
    end
  end

  // A lowered timing value leaves the tracker's running counters with their
  // old remainders, so after a timing write the old chain also counts until
  // a forced refresh has been placed
  mch_timing_cfg_t timing_previous_q;
  longint          force_limit_previous_q;
  longint          force_limit_old_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_previous_q      <= '0;
      force_limit_previous_q <= 0;
      force_limit_old_q      <= 0;
    end else begin
      timing_previous_q      <= regs_sched_timing_i;
      force_limit_previous_q <= force_limit;
      if (regs_sched_timing_i != timing_previous_q) begin
        force_limit_old_q <= latest(force_limit_old_q, force_limit_previous_q);
      end else if (force_waiting && sched_ref_done_o) begin
        force_limit_old_q <= 0;
      end
    end
  end

  assign force_bound = latest(force_limit, force_limit_old_q);

  a_forced_refresh_placed :
  assert property (@(posedge clk) disable iff (!rst_n) force_wait_q <= force_bound)
  else $error("forced wait %0d cycles, limit %0d", $sampled(force_wait_q), $sampled(force_bound));

endmodule

bind mch_scheduler mch_scheduler_chk #(.QUEUE_DEPTH(QUEUE_DEPTH)) u_chk (.*);
