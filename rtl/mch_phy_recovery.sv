// Alert recovery of one subchannel. After a parity alert or a read beat error
// it holds the scheduler and stops retirement, waits for the alert, the guard
// and the read aligner, then drives a PREab, reopens the head-state rows,
// replays the window at its first spacing and closes with a PREab that enters
// the window. A beat error that no alert explains is a PHY data error. Too
// many alerts and PHY data errors without a RD or WR retiring, or one alert
// held too long, fail the subchannel for good.
module mch_phy_recovery
  import mch_pkg::*;
#(
    parameter int RETIRE_LANES = 4
) (
    input logic clk,
    input logic rst_n,

    input logic           [         RETRY_LIMIT_W-1:0] regs_recovery_retry_limit_i,
    input logic           [                       7:0] regs_recovery_window_i,
    input logic                                        seq_recovery_alert_n_i,
    input logic                                        seq_recovery_beat_error_i,
    input mch_dram_addr_t                              seq_recovery_beat_dram_i,
    input logic                                        seq_recovery_init_done_i,
    input logic                                        seq_recovery_retime_i,
    input logic                                        align_recovery_idle_i,
    input logic                                        guard_recovery_clear_i,
    input logic                                        guard_recovery_settle_i,
    input logic           [                 NCK_W-1:0] guard_recovery_act_gap_i,
    input logic           [                       6:0] window_recovery_count_i,
    input logic           [$clog2(RETIRE_LANES+1)-1:0] window_recovery_retired_i,

    input mch_sched_cmd_t [1:0]             window_recovery_replay_cmd_i,
    input logic           [1:0][HOST_W-1:0] window_recovery_replay_host_i,
    input logic                             window_recovery_replay_due_i,
    input logic                             window_recovery_replay_pair_i,
    input logic                             window_recovery_replay_done_i,
    input logic           [1:0]             window_recovery_replay_close_i,
    input logic                             window_recovery_column_retired_i,
    input mch_dfi_cmd_t                     window_recovery_oldest_i,

    input logic [NUM_BANKS-1:0]             head_recovery_open_i,
    input logic [NUM_BANKS-1:0][ ROW_W-1:0] head_recovery_row_i,
    input logic [NUM_BANKS-1:0][HOST_W-1:0] head_recovery_host_i,

    output logic                             recovery_seq_active_o,
    output mch_sched_cmd_t [1:0]             recovery_seq_cmd_o,
    output logic           [1:0]             recovery_window_push_o,
    output logic           [1:0][HOST_W-1:0] recovery_seq_host_o,
    output logic                             recovery_window_stop_o,
    output logic                             recovery_window_rewind_o,
    output logic           [1:0]             recovery_window_take_o,
    output logic                             recovery_window_close_o,

    output logic       recovery_sched_hold_o,
    output logic       recovery_seq_failed_o,
    output logic       recovery_regs_alert_o,
    output logic       recovery_phy_error_o,
    output mch_event_t recovery_log_event_o
);

  localparam int STUCK_W = 8;
  localparam logic [STUCK_W-1:0] STUCK_LAST = '1;

  typedef enum logic [2:0] {
    REC_RUN,
    REC_SETTLE,
    REC_REOPEN,
    REC_REPLAY,
    REC_CLOSE,
    REC_RESUME,
    REC_FAILING,
    REC_FAILED
  } recovery_state_e;

  recovery_state_e                     state_q;
  recovery_state_e                     state_next;
  logic                                running_q;
  logic                                failing_q;
  logic                                failed_q;
  logic                                in_settle_q;
  logic                                in_reopen_q;
  logic                                in_replay_q;
  logic                                in_close_q;
  logic                                in_resume_q;
  logic                                alert_n_previous_q;
  logic            [      STUCK_W-1:0] low_cycles_q;
  logic            [RETRY_LIMIT_W-1:0] retries_q;
  logic            [    NUM_BANKS-1:0] reopen_q;
  logic            [        NCK_W-1:0] act_wait_q;
  logic                                first_q;
  logic                                guarded;
  logic            [              1:0] fail_wait_q;
  logic                                last_close_q;
  logic                                alert_seen_q;
  logic                                beat_seen_q;
  logic            [              7:0] beat_wait_q;
  logic            [              7:0] beat_start_q;
  logic                                beat_armed_q;
  mch_dram_addr_t                      beat_dram_q;

  logic                                alert_low;
  logic                                alert_event;
  logic                                stuck;
  logic            [RETRY_LIMIT_W-1:0] retry_limit;
  logic                                retry_failed;
  logic                                beat_error;
  logic                                beat_fire;
  logic                                beat_due;
  logic                                decide;
  logic                                phy_data;
  logic                                phy_failed;
  logic                                settled;
  logic                                precharge;
  logic                                reopen;
  logic                                replay;
  logic                                close;
  logic                                fail_now;
  logic            [    BANK_ID_W-1:0] reopen_bank;

  assign alert_low = !seq_recovery_alert_n_i;

  // Alert edges and the stuck-alert count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alert_n_previous_q <= 1'b1;
    end else begin
      alert_n_previous_q <= seq_recovery_alert_n_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_cycles_q <= '0;
    end else if (!alert_low) begin
      low_cycles_q <= '0;
    end else if (seq_recovery_init_done_i && (low_cycles_q != STUCK_LAST)) begin
      low_cycles_q <= low_cycles_q + STUCK_W'(1);
    end
  end

  assign stuck = seq_recovery_init_done_i && alert_low && (low_cycles_q == STUCK_LAST)
                 && !failing_q && !failed_q;

  // An alert that starts or restarts a recovery. During settle only a new
  // falling edge counts, since the first alert may still be low there.
  always_comb begin
    unique case (state_q)
      REC_RUN: alert_event = seq_recovery_init_done_i && alert_low;
      REC_SETTLE: alert_event = alert_n_previous_q && alert_low;
      REC_REOPEN, REC_REPLAY, REC_CLOSE, REC_RESUME: alert_event = alert_low;
      default: alert_event = 1'b0;
    endcase
  end

  assign beat_error = seq_recovery_beat_error_i && seq_recovery_init_done_i
                      && !failing_q && !failed_q;

  // Causes seen since the last precharge. A RD that a parity error dropped
  // loses its beats before the alert can arrive, so a beat error acts only a
  // replay window later, and an alert seen by then takes the blame.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alert_seen_q <= 1'b0;
      beat_seen_q  <= 1'b0;
    end else if (precharge) begin
      alert_seen_q <= 1'b0;
      beat_seen_q  <= 1'b0;
    end else begin
      if (alert_event) begin
        alert_seen_q <= 1'b1;
      end
      if (beat_error) begin
        beat_seen_q <= 1'b1;
      end
    end
  end

  // The recovery starts a replay window after the first beat error, and a
  // later one must not push that back. Settle waits a replay window after the
  // last one, so the two counts are kept apart.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_wait_q <= '0;
    end else if (beat_error) begin
      beat_wait_q <= regs_recovery_window_i;
    end else if (beat_wait_q != '0) begin
      beat_wait_q <= beat_wait_q - 8'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_start_q <= '0;
    end else if (beat_error && !beat_armed_q) begin
      beat_start_q <= regs_recovery_window_i;
    end else if (beat_start_q != '0) begin
      beat_start_q <= beat_start_q - 8'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_armed_q <= 1'b0;
    end else if (alert_event || beat_fire || precharge) begin
      beat_armed_q <= 1'b0;
    end else if (beat_error) begin
      beat_armed_q <= 1'b1;
    end
  end

  assign beat_fire = beat_armed_q && (beat_start_q == '0) && !failing_q && !failed_q;

  // Cycle A of a beat error, the cycle before it fires. Retirement stops here,
  // as the raw alert pin stops it in cycle A of an alert.
  assign beat_due  = beat_armed_q && (beat_start_q == 8'd1);

  always_ff @(posedge clk) begin
    if (beat_error && !beat_seen_q) begin
      beat_dram_q <= seq_recovery_beat_dram_i;
    end
  end

  // Retry count, cleared only by a RD or WR retiring. Retired ACTs and
  // PREabs must not clear it, or a close that always meets a parity error
  // would keep the subchannel looping without ever serving or failing.
  assign retry_limit  = (regs_recovery_retry_limit_i == '0) ? RETRY_LIMIT_W'(1) :
      regs_recovery_retry_limit_i;
  assign retry_failed = alert_event && ((retries_q + RETRY_LIMIT_W'(1)) >= retry_limit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retries_q <= '0;
    end else if (window_recovery_column_retired_i) begin
      retries_q <= '0;
    end else if ((alert_event || phy_data) && (retries_q != '1)) begin
      retries_q <= retries_q + RETRY_LIMIT_W'(1);
    end
  end

  // Steps of the cycle. The end of settle decides whether the round was a
  // PHY data error, which may fail the subchannel instead of precharging.
  assign settled = seq_recovery_alert_n_i && guard_recovery_clear_i && align_recovery_idle_i
                   && (beat_wait_q == '0);
  assign decide = in_settle_q && settled && !stuck && !beat_error;
  assign phy_data = decide && beat_seen_q && !alert_seen_q;
  assign phy_failed = phy_data && ((retries_q + RETRY_LIMIT_W'(1)) >= retry_limit);
  assign precharge = decide && !phy_failed;
  assign reopen = in_reopen_q && !alert_low && (reopen_q != '0)
                  && (guarded ? guard_recovery_clear_i : (act_wait_q == '0));
  assign replay = in_replay_q && !alert_low && !window_recovery_replay_done_i
                  && (guarded ? guard_recovery_clear_i : window_recovery_replay_due_i);
  assign close = in_close_q && !alert_low && guard_recovery_clear_i;
  assign fail_now = failing_q && (fail_wait_q == '0) && align_recovery_idle_i;

  always_comb begin
    state_next = state_q;
    if (stuck || retry_failed || phy_failed) begin
      state_next = REC_FAILING;
    end else if (alert_event || (beat_fire && !in_settle_q)) begin
      state_next = REC_SETTLE;
    end else begin
      unique case (state_q)
        REC_RUN: ;
        REC_SETTLE: begin
          if (precharge) begin
            state_next = REC_REOPEN;
          end
        end
        REC_REOPEN: begin
          if (reopen_q == '0) begin
            state_next = REC_REPLAY;
          end
        end
        REC_REPLAY: begin
          if (window_recovery_replay_done_i) begin
            state_next = last_close_q ? REC_RESUME : REC_CLOSE;
          end
        end
        REC_CLOSE: begin
          if (close) begin
            state_next = REC_RESUME;
          end
        end
        REC_RESUME: begin
          if (guard_recovery_clear_i) begin
            state_next = REC_RUN;
          end
        end
        REC_FAILING: begin
          if (fail_now) begin
            state_next = REC_FAILED;
          end
        end
        REC_FAILED: ;
        default: state_next = REC_FAILED;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= REC_RUN;
    end else if (state_next != state_q) begin
      state_q <= state_next;
    end
  end

  // State flags
  // The hold and the failed flag fan out to every stage of the scheduler and
  // the queues, and the step states gate the commands that the window takes
  // in, so they come from flops of their own, loaded with the state, instead
  // of from a decode of it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b1;
      failing_q <= 1'b0;
      failed_q <= 1'b0;
      in_settle_q <= 1'b0;
      in_reopen_q <= 1'b0;
      in_replay_q <= 1'b0;
      in_close_q <= 1'b0;
      in_resume_q <= 1'b0;
    end else if (state_next != state_q) begin
      running_q <= state_next == REC_RUN;
      failing_q <= state_next == REC_FAILING;
      failed_q <= state_next == REC_FAILED;
      in_settle_q <= state_next == REC_SETTLE;
      in_reopen_q <= state_next == REC_REOPEN;
      in_replay_q <= state_next == REC_REPLAY;
      in_close_q <= state_next == REC_CLOSE;
      in_resume_q <= state_next == REC_RESUME;
    end
  end

  // A stuck alert is dated by its 256th low cycle and a counted one by its
  // first, which the sequencer saw one cycle late. A PHY data error fails at
  // once, since settle has already drained the aligner.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_wait_q <= '0;
    end else if ((state_next == REC_FAILING) && (state_q != REC_FAILING)) begin
      fail_wait_q <= stuck ? 2'd2 : (phy_failed ? 2'd0 : 2'd1);
    end else if (fail_wait_q != '0) begin
      fail_wait_q <= fail_wait_q - 2'd1;
    end
  end

  // Reopen and replay progress
  always_comb begin
    reopen_bank = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (reopen_q[b]) begin
        reopen_bank = BANK_ID_W'(b);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reopen_q <= '0;
    end else if (precharge) begin
      reopen_q <= head_recovery_open_i;
    end else if (reopen) begin
      reopen_q[reopen_bank] <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_wait_q <= '0;
    end else if (reopen) begin
      act_wait_q <= (guard_recovery_act_gap_i == '0) ? '0 : guard_recovery_act_gap_i - NCK_W'(1);
    end else if (act_wait_q != '0) begin
      act_wait_q <= act_wait_q - NCK_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= 1'b0;
    end else if (precharge || (in_reopen_q && (reopen_q == '0))) begin
      first_q <= 1'b1;
    end else if (reopen || replay) begin
      first_q <= 1'b0;
    end
  end

  // Timing writes
  // From the write to one cycle after the guard's settle, and afterwards
  // while the window still holds a command pushed before the write, every
  // reopen and replay step waits for the guard, which has the new distances.
  // The flag is a flop, so the step decision sees only one more OR input. The
  // window's count holds its level before the last cycle's retirements,
  // which it keeps in a register of their own. Both are flops, so the late
  // retirement stays off this logic. Nothing is pushed during the settle,
  // and from its end the entries held then are counted down as they retire.
  // The count can include the retirements of the settle's last cycle, which
  // only makes the flag last longer.
  localparam int HELD_W = 7;  // up to the window's 64 entries

  logic [HELD_W-1:0] retired_count;
  logic [HELD_W-1:0] older_q;
  logic [HELD_W-1:0] older_next;
  logic              retimed_q;

  assign retired_count = HELD_W'(window_recovery_retired_i);

  always_comb begin
    if (guard_recovery_settle_i) begin
      older_next = window_recovery_count_i;
    end else begin
      older_next = (older_q > retired_count) ? older_q - retired_count : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q <= '0;
    end else if (guard_recovery_settle_i || (older_q != '0)) begin
      older_q <= older_next;
    end
  end

  // Set in the cycle after the write, held through the settle and one cycle
  // beyond it, then while entries from before the write remain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retimed_q <= 1'b0;
    end else begin
      retimed_q <= seq_recovery_retime_i || guard_recovery_settle_i || (older_next != '0);
    end
  end

  assign guarded = first_q || retimed_q;

  // A replayed close ends the replay and no further PREab is pushed, so
  // faulty closes in a row cannot pile up in the window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_close_q <= 1'b0;
    end else if (precharge) begin
      last_close_q <= 1'b0;
    end else if (replay) begin
      last_close_q <= window_recovery_replay_pair_i ? window_recovery_replay_close_i[1] :
          window_recovery_replay_close_i[0];
    end
  end

  // Commands of the recovery, all in slot 0 except the replayed ones
  mch_sched_cmd_t step_cmd;

  always_comb begin
    step_cmd         = '0;
    step_cmd.src     = SRC_NONE;
    step_cmd.valid   = precharge || reopen || close;
    step_cmd.cmd.cmd = reopen ? CMD_ACT : CMD_PREAB;
    if (reopen) begin
      step_cmd.cmd.bg   = reopen_bank[BANK_ID_W-1:BANK_W];
      step_cmd.cmd.bank = reopen_bank[BANK_W-1:0];
      step_cmd.cmd.row  = head_recovery_row_i[reopen_bank];
    end
  end

  always_comb begin
    recovery_seq_cmd_o     = '0;
    recovery_window_push_o = '0;
    recovery_seq_host_o    = '0;
    recovery_window_take_o = '0;
    if (replay) begin
      recovery_window_take_o      = {window_recovery_replay_pair_i, 1'b1};
      recovery_seq_cmd_o          = window_recovery_replay_cmd_i;
      recovery_seq_cmd_o[1].valid = window_recovery_replay_pair_i;
      recovery_seq_host_o         = window_recovery_replay_host_i;
    end else begin
      recovery_seq_cmd_o[0]    = step_cmd;
      recovery_seq_host_o[0]   = reopen ? head_recovery_host_i[reopen_bank] : '0;
      recovery_window_push_o[0] = close;
    end
  end

  assign recovery_seq_active_o = !running_q;
  assign recovery_window_rewind_o = precharge;
  assign recovery_window_close_o = close;

  // Hold and stop from the cycle after the alert, or from a beat error's
  // delayed start, and for ever once failed
  assign recovery_sched_hold_o = !running_q || (seq_recovery_init_done_i && alert_low) || beat_fire;

  // Retirement is registered, so the stop lifts in the last cycle of the
  // resume. What pops then retires in the cycle in which normal traffic
  // starts, as the retirement rule allows.
  logic resume_ends;

  assign resume_ends = in_resume_q && (state_next == REC_RUN);
  assign recovery_window_stop_o = (recovery_sched_hold_o && !resume_ends) || beat_due;

  // Failure and alert reports
  assign recovery_seq_failed_o = failed_q || fail_now;
  assign recovery_regs_alert_o = alert_n_previous_q && alert_low;
  assign recovery_phy_error_o = phy_data;

  // One command event a cycle. A PHY data error is decided in settle and a
  // failure at least a cycle later, so the two records never meet.
  always_comb begin
    recovery_log_event_o       = '0;
    recovery_log_event_o.valid = fail_now || phy_data;
    recovery_log_event_o.src   = EVT_SRC_CMD;
    if (phy_data) begin
      recovery_log_event_o.kind = EVT_PHY_DATA;
      recovery_log_event_o.dram = beat_dram_q;
    end else begin
      recovery_log_event_o.kind      = EVT_REPLAY_FAIL;
      recovery_log_event_o.dram.bg   = window_recovery_oldest_i.bg;
      recovery_log_event_o.dram.bank = window_recovery_oldest_i.bank;
    end
  end

endmodule
