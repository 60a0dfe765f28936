// Assertions on the PHY sequencer
module mch_phy_seq_chk
  import mch_pkg::*;
#(
    parameter int RETIRE_LANES = 4
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input mch_timing_cfg_t                       regs_phy_timing_i,
    input logic            [                7:0] regs_phy_replay_window_i,
    input mch_sched_cmd_t  [                1:0] sched_phy_cmd_i,
    input logic                                  sched_phy_act_scrub_i,
    input mch_act_report_t                       phy_act_o,
    input mch_wr_burst_t                         wrp_phy_burst_i,
    input mch_rd_half_t                          phy_rdp_half_o,
    input mch_retire_t                           phy_retire_o,
    input logic                                  phy_init_done_o,
    input logic                                  phy_error_o,
    input logic                                  phy_sched_hold_o,
    input logic                                  phy_sub_failed_o,
    input mch_dfi_slots_t                        seq_dfi_cmd_o,
    input logic            [BEATS_PER_CYCLE-1:0] seq_dfi_wrdata_en_o,
    input mch_sched_cmd_t  [                1:0] placed,
    input mch_sched_cmd_t  [                1:0] lanes,
    input logic                                  write_issue,
    input logic                                  launch_seq_overflow,
    input logic                                  launch_seq_orphan,
    input logic                                  launch_seq_late,
    input logic                                  launch_seq_collision,
    input logic                                  align_seq_overflow,
    input logic                                  align_seq_unexpected,
    input logic                                  recovery_seq_failed,
    input logic                                  beat_error_q,
    input logic                                  init_seq_done,
    input logic            [      RET_SLOTS-1:0] lost_q,
    input logic                                  window_seq_overflow,
    input logic                                  alert_n_q,
    input logic                                  init_seq_reset_guard,
    input logic                                  recovery_window_rewind,
    input logic            [   RETIRE_LANES-1:0] window_head_valid
);

  localparam int CWL_MIN = 16;
  localparam int CWL_MAX = 48;
  localparam int BURST_DELAY_MAX = 4;
  localparam int RETIRE_SLACK = 8;
  localparam int COLUMNS = 64;
  localparam int COLUMN_POINTER_W = $clog2(COLUMNS);

  function automatic logic two_slot(input mch_cmd_e command);
    return command inside {CMD_ACT, CMD_RD, CMD_WR, CMD_MRW};
  endfunction

  // Scheduler placement
  for (genvar i = 0; i < 2; i++) begin : g_placement
    nothing_before_init :
    assert property (@(posedge clk) disable iff (!rst_n)
      sched_phy_cmd_i[i].valid |-> phy_init_done_o)
    else $error("scheduler command %0d before init done", i);

    two_slot_fits :
    assert property (@(posedge clk) disable iff (!rst_n) (sched_phy_cmd_i[i].valid && two_slot(
        sched_phy_cmd_i[i].cmd.cmd
    )) |-> (sched_phy_cmd_i[i].slot != 2'd3));

    not_a_nop :
    assert property (@(posedge clk) disable iff (!rst_n)
      sched_phy_cmd_i[i].valid |-> (sched_phy_cmd_i[i].cmd.cmd != CMD_NOP));
  end

  logic [SLOTS_PER_CYCLE-1:0] slots_taken[2];

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      slots_taken[i] = '0;
      if (sched_phy_cmd_i[i].valid) begin
        slots_taken[i][sched_phy_cmd_i[i].slot] = 1'b1;
        if (two_slot(sched_phy_cmd_i[i].cmd.cmd) && (sched_phy_cmd_i[i].slot != 2'd3)) begin
          slots_taken[i][sched_phy_cmd_i[i].slot+2'd1] = 1'b1;
        end
      end
    end
  end

  commands_do_not_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) (slots_taken[0] & slots_taken[1]) == '0)
  else $error("scheduler commands overlap on the slots");

  one_column_command :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(lanes[0].valid && lanes[1].valid
      && (lanes[0].cmd.cmd inside {CMD_RD, CMD_WR})
      && (lanes[1].cmd.cmd inside {CMD_RD, CMD_WR})));

  // DFI slots
  for (genvar s = 0; s < SLOTS_PER_CYCLE - 1; s++) begin : g_second_slot
    second_slot_empty :
    assert property (@(posedge clk) disable iff (!rst_n) two_slot(
        seq_dfi_cmd_o[s].cmd
    ) |-> (seq_dfi_cmd_o[s+1].cmd == CMD_NOP));
  end

  last_slot_single :
  assert property (@(posedge clk) disable iff (!rst_n) !two_slot(
      seq_dfi_cmd_o[SLOTS_PER_CYCLE-1].cmd
  ));

  // Init
  logic init_done_previous_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_previous_q <= 1'b0;
    end else begin
      init_done_previous_q <= phy_init_done_o;
    end
  end

  init_done_sticks :
  assert property (@(posedge clk) disable iff (!rst_n) init_done_previous_q |-> phy_init_done_o);

  init_done_needs_alert_high :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(phy_init_done_o) |-> alert_n_q);

  reset_guard_sets_no_error :
  assert property (@(posedge clk) disable iff (!rst_n) init_seq_reset_guard |-> !phy_error_o);

  init_uses_slot_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    !init_done_previous_q |-> (seq_dfi_cmd_o[1].cmd == CMD_NOP) && (seq_dfi_cmd_o[2].cmd == CMD_NOP)
                              && (seq_dfi_cmd_o[3].cmd == CMD_NOP));

  // Write bursts come in WR order, at most four cycles after the WR
  logic [BURST_DELAY_MAX-2:0] write_history_q;
  logic [                3:0] bursts_owed_q;
  logic [                3:0] bursts_owed;
  logic [                3:0] recent_writes;

  assign bursts_owed   = bursts_owed_q + 4'(write_issue) - 4'(wrp_phy_burst_i.valid);
  assign recent_writes = 4'(write_issue) + 4'($countones(write_history_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_history_q <= '0;
      bursts_owed_q   <= '0;
    end else begin
      write_history_q <= {write_history_q[BURST_DELAY_MAX-3:0], write_issue};
      bursts_owed_q   <= bursts_owed;
    end
  end

  burst_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) bursts_owed <= recent_writes)
  else $error("write burst more than %0d cycles after its WR", BURST_DELAY_MAX);

  write_latency_supported :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_issue |-> (regs_phy_timing_i.t_cwl >= NCK_W'(CWL_MIN))
                    && (regs_phy_timing_i.t_cwl <= NCK_W'(CWL_MAX)))
  else $error("t_cwl %0d outside %0d to %0d", regs_phy_timing_i.t_cwl, CWL_MIN, CWL_MAX);

  // Write launch
  no_write_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !launch_seq_overflow)
  else $error("more WRs in flight than the launcher holds");

  no_orphan_burst :
  assert property (@(posedge clk) disable iff (!rst_n) !launch_seq_orphan)
  else $error("write burst with no WR");

  no_late_burst :
  assert property (@(posedge clk) disable iff (!rst_n) !launch_seq_late)
  else $error("write burst not there when its data must go out");

  no_burst_collision :
  assert property (@(posedge clk) disable iff (!rst_n) !launch_seq_collision)
  else $error("write bursts overlap on the data bus");

  // Read alignment
  no_read_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !align_seq_overflow)
  else $error("more RDs in flight than the aligner holds");

  // A stray or missing beat is a PHY fault, not a design fault, so we check
  // that it stops traffic or is reported rather than that it never happens.
  // The testbench fails every test that ends with PHY_ERROR set unless the
  // test caused it.
  // The window pops a column command a cycle before it shows on the retire
  // port, so the lost flags of that cycle are indexed with the slot that
  // retires now. $past of the indexed flag would take last cycle's slot.
  logic [RET_SLOTS-1:0] lost_before_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_before_q <= '0;
    end else begin
      lost_before_q <= lost_q;
    end
  end

  lost_read_never_retires :
  assert property (@(posedge clk) disable iff (!rst_n)
    (phy_retire_o.valid && (phy_retire_o.src inside {SRC_RQ, SRC_WQ_MRD}) && !phy_sub_failed_o)
    |-> !lost_before_q[phy_retire_o.ret_slot])
  else $error("RD of return slot %0d retired after losing beats", phy_retire_o.ret_slot);

  // The aligner flags an unexpected beat in cycle E, the cycle after it. From
  // E + 1 nothing retires until the recovery's precharge, and a pop shows as a
  // retirement in the next cycle, so nothing may pop from E on.
  logic unexpected_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unexpected_held_q <= 1'b0;
    end else if (recovery_window_rewind || recovery_seq_failed) begin
      unexpected_held_q <= 1'b0;
    end else if (align_seq_unexpected && init_seq_done) begin
      unexpected_held_q <= 1'b1;
    end
  end

  no_retire_after_unexpected_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((align_seq_unexpected && init_seq_done) || unexpected_held_q) |-> (window_head_valid == '0))
  else $error("window retirement popped after an unexpected read beat");

  beat_error_before_init_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
    (beat_error_q && !init_seq_done) |=> phy_error_o)
  else $error("read beat error before init was not reported");

  // A RD leaves the window only with its burst whole, unless a recovery
  // is under way that will replay it
  logic [RET_SLOTS-1:0] whole_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      whole_seen_q <= '0;
    end else begin
      for (int s = 0; s < RET_SLOTS; s++) begin
        if ((lanes[0].valid && (lanes[0].cmd.cmd == CMD_RD) && (lanes[0].ret_slot == RET_IDX_W'(s)))
            || (lanes[1].valid && (lanes[1].cmd.cmd == CMD_RD)
                && (lanes[1].ret_slot == RET_IDX_W'(s)))) begin
          whole_seen_q[s] <= 1'b0;
        end else if (phy_rdp_half_o.valid && phy_rdp_half_o.half
                     && (phy_rdp_half_o.ret_slot == RET_IDX_W'(s))) begin
          whole_seen_q[s] <= 1'b1;
        end
      end
    end
  end

  // The retirement may come with the second half itself
  read_retires_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
    (phy_retire_o.valid && (phy_retire_o.src inside {SRC_RQ, SRC_WQ_MRD}) && !phy_sub_failed_o)
    |-> whole_seen_q[phy_retire_o.ret_slot]
        || (phy_rdp_half_o.valid && phy_rdp_half_o.half
            && (phy_rdp_half_o.ret_slot == phy_retire_o.ret_slot)))
  else $error("RD of return slot %0d retired without its whole burst", phy_retire_o.ret_slot);

  second_half_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
    (phy_rdp_half_o.valid && !phy_rdp_half_o.half)
    |=> phy_rdp_half_o.valid && phy_rdp_half_o.half);

  logic [RET_IDX_W-1:0] half_slot_previous_q;

  always_ff @(posedge clk) begin
    half_slot_previous_q <= phy_rdp_half_o.ret_slot;
  end

  second_half_same_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    (phy_rdp_half_o.valid && phy_rdp_half_o.half) |-> (phy_rdp_half_o.ret_slot == half_slot_previous_q));

  // Retirement, in issue order, never before the window has passed and never
  // long after it
  logic        [$bits(mch_retire_t)-1:0] column_q        [COLUMNS];
  logic        [                   15:0] column_cycle_q  [COLUMNS];
  logic        [            COLUMNS-1:0] column_held_q;
  logic        [   COLUMN_POINTER_W-1:0] column_write_q;
  logic        [   COLUMN_POINTER_W-1:0] column_read_q;
  logic        [     COLUMN_POINTER_W:0] column_count_q;
  mch_retire_t                           column_issued;
  mch_retire_t                           column_expected;
  logic        [                   15:0] column_age;
  logic        [                   15:0] window_cycles;
  logic        [                   15:0] cycle_q;

  // Cycles of our own, because a command held through recoveries can stay in
  // the window past the wrap of the sequencer's 9-bit time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 16'd1;
    end
  end

  always_comb begin
    column_issued = '0;
    for (int i = 0; i < 2; i++) begin
      if (placed[i].valid && (placed[i].cmd.cmd inside {CMD_RD, CMD_WR})) begin
        column_issued = '{
            valid: 1'b1,
            src: placed[i].src,
            index: placed[i].index,
            ret_slot: placed[i].ret_slot
        };
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_write_q <= '0;
      column_read_q  <= '0;
      column_count_q <= '0;
      column_held_q  <= '0;
    end else begin
      // A recovery or a beat error delays every retirement behind it
      if (phy_sched_hold_o || beat_error_q) begin
        column_held_q <= '1;
      end
      if (column_issued.valid) begin
        column_q[column_write_q]       <= column_issued;
        column_cycle_q[column_write_q] <= cycle_q;
        column_held_q[column_write_q]  <= phy_sched_hold_o;
        column_write_q                 <= column_write_q + COLUMN_POINTER_W'(1);
      end
      if (phy_retire_o.valid) begin
        column_read_q <= column_read_q + COLUMN_POINTER_W'(1);
      end
      column_count_q <= column_count_q + (COLUMN_POINTER_W + 1)'(column_issued.valid)
                        - (COLUMN_POINTER_W + 1)'(phy_retire_o.valid);
    end
  end

  assign column_expected = column_q[column_read_q];
  assign column_age      = cycle_q - column_cycle_q[column_read_q];
  assign window_cycles   = (regs_phy_replay_window_i == '0) ? 16'd1 : 16'(regs_phy_replay_window_i);

  retire_has_command :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_retire_o.valid |-> (column_count_q != '0))
  else $error("retirement with no column command in the window");

  retire_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_retire_o.valid |-> (phy_retire_o == column_expected))
  else $error("retirement out of issue order");

  retire_after_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_retire_o.valid |-> (column_age >= window_cycles + 16'd1))
  else $error("retirement %0d cycles after issue, window %0d", column_age, window_cycles);

  // A RD may also wait for its burst, whose last half is cut latest from
  // slot 3, ceil((3 + t_cl)/4) + 1 cycles after it is driven
  logic [15:0] read_limit;
  logic [15:0] retire_limit;
  logic       expected_read;

  assign read_limit = 16'((int'(regs_phy_timing_i.t_cl) + 6) / 4 + 3);
  assign expected_read = column_expected.src inside {SRC_RQ, SRC_WQ_MRD};
  assign retire_limit = (expected_read && (read_limit > window_cycles)) ? read_limit
                                                                        : window_cycles;

  retire_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((column_count_q != '0) && !column_held_q[column_read_q])
    |-> (column_age <= retire_limit + 16'(1 + RETIRE_SLACK)))
  else $error("column command not retired %0d cycles after issue", column_age);

  no_window_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !window_seq_overflow)
  else $error("replay window full");

  // Alert recovery. The scheduler stops within a cycle of the hold, nothing
  // retires during it, and a failed subchannel drives nothing.
  logic hold_previous_q;
  logic alert_rise_q;
  logic quiet_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_previous_q <= 1'b0;
      alert_rise_q    <= 1'b0;
      quiet_q         <= 1'b0;
    end else begin
      hold_previous_q <= phy_sched_hold_o;
      alert_rise_q    <= phy_sched_hold_o && !hold_previous_q;
      if (alert_rise_q) begin
        quiet_q <= 1'b1;
      end else if ((seq_dfi_cmd_o[0].cmd == CMD_PREAB) || phy_sub_failed_o) begin
        quiet_q <= 1'b0;
      end
    end
  end

  for (genvar i = 0; i < 2; i++) begin : g_hold
    scheduler_obeys_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      hold_previous_q |-> !sched_phy_cmd_i[i].valid)
    else $error("scheduler command %0d while held", i);
  end

  quiet_until_precharge :
  assert property (@(posedge clk) disable iff (!rst_n)
    quiet_q |-> (seq_dfi_cmd_o == '0)
                || ((seq_dfi_cmd_o[0].cmd == CMD_PREAB) && (seq_dfi_cmd_o[1].cmd == CMD_NOP)
                    && (seq_dfi_cmd_o[2].cmd == CMD_NOP) && (seq_dfi_cmd_o[3].cmd == CMD_NOP)))
  else $error("command driven after the alert and before the recovery PREab");

  // What pops in the hold's last cycle retires as normal traffic starts
  no_retire_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_sched_hold_o ##1 phy_sched_hold_o |-> !phy_retire_o.valid)
  else $error("retirement during a recovery");

  failed_drives_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_sub_failed_o |-> (seq_dfi_cmd_o == '0) && phy_sched_hold_o)
  else $error("command driven by a failed subchannel");

  failed_sticks :
  assert property (@(posedge clk) disable iff (!rst_n) phy_sub_failed_o |=> phy_sub_failed_o);

  // The scrub mark of a placed ACT reaches its report, and a recovery's ACTs carry none
  act_scrub_from_placed :
  assert property (@(posedge clk) disable iff (!rst_n) phy_act_o.scrub == $past(
      placed[1].valid && (placed[1].cmd.cmd == CMD_ACT) && sched_phy_act_scrub_i
  ));

  act_scrub_never_replayed :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_act_o.scrub |-> phy_act_o.valid && !phy_act_o.replayed);

  // Status
  error_sticks :
  assert property (@(posedge clk) disable iff (!rst_n) phy_error_o |=> phy_error_o);

  data_enable_only_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    (seq_dfi_wrdata_en_o != '0) |-> phy_init_done_o);

  // The head state follows a retirement one cycle late, so nothing may retire
  // in the cycle of a precharge or the one before, when the recovery reads it
  head_settled_at_precharge :
  assert property (@(posedge clk) disable iff (!rst_n)
    recovery_window_rewind |-> (window_head_valid == '0) && ($past(
      window_head_valid
  ) == '0));

endmodule

bind mch_phy_seq mch_phy_seq_chk #(.RETIRE_LANES(RETIRE_LANES)) u_chk (.*);
