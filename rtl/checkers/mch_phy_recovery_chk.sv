// Assertions on the alert recovery
module mch_phy_recovery_chk
  import mch_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic           [              7:0] regs_recovery_window_i,
    input logic                               seq_recovery_alert_n_i,
    input logic                               guard_recovery_clear_i,
    input logic                               guard_recovery_settle_i,
    input logic                               align_recovery_idle_i,
    input logic                               window_recovery_column_retired_i,
    input mch_sched_cmd_t [              1:0] recovery_seq_cmd_o,
    input logic                               recovery_seq_active_o,
    input logic                               recovery_sched_hold_o,
    input logic                               recovery_seq_failed_o,
    input logic                               recovery_window_stop_o,
    input mch_event_t                         recovery_log_event_o,
    input logic           [              2:0] state_q,
    input logic                               running_q,
    input logic                               failing_q,
    input logic                               failed_q,
    input logic                               in_settle_q,
    input logic                               in_reopen_q,
    input logic                               in_replay_q,
    input logic                               in_close_q,
    input logic                               in_resume_q,
    input logic           [RETRY_LIMIT_W-1:0] retries_q,
    input logic                               last_close_q,
    input logic                               precharge,
    input logic                               reopen,
    input logic                               replay,
    input logic                               close,
    input logic                               fail_now,
    input logic                               retimed_q,
    input logic                               phy_data,
    input logic                               beat_error,
    input logic                               beat_fire,
    input logic                               beat_armed_q,
    input logic           [              7:0] beat_start_q,
    input logic           [              7:0] beat_wait_q
);

  localparam logic [2:0] RUN = 3'd0;
  localparam logic [2:0] SETTLE = 3'd1;
  localparam logic [2:0] REOPEN = 3'd2;
  localparam logic [2:0] REPLAY = 3'd3;
  localparam logic [2:0] CLOSE = 3'd4;
  localparam logic [2:0] RESUME = 3'd5;
  localparam logic [2:0] FAILING = 3'd6;
  localparam logic [2:0] FAILED = 3'd7;

  // Settle and the failed state drive nothing but the PREab that ends settle
  settle_is_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((state_q == SETTLE) && !precharge) |-> !recovery_seq_cmd_o[0].valid && !recovery_seq_cmd_o[1].valid);

  failed_is_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state_q inside {FAILING, FAILED}) |-> !recovery_seq_cmd_o[0].valid
                                           && !recovery_seq_cmd_o[1].valid);

  // Every step waits for the alert to be high, and the PREabs for the guard
  steps_need_alert_high :
  assert property (@(posedge clk) disable iff (!rst_n)
    (precharge || reopen || replay || close) |-> seq_recovery_alert_n_i);

  precharge_after_settle :
  assert property (@(posedge clk) disable iff (!rst_n)
    precharge |-> guard_recovery_clear_i && align_recovery_idle_i);

  // A replayed close is the close, and no second PREab follows it
  no_close_after_replayed_close :
  assert property (@(posedge clk) disable iff (!rst_n) close |-> !last_close_q);

  close_after_guard :
  assert property (@(posedge clk) disable iff (!rst_n) close |-> guard_recovery_clear_i);

  // After a timing write the recorded gaps are stale, so every step waits
  // for the guard, and the settle itself drives nothing
  retimed_steps_wait_for_guard :
  assert property (@(posedge clk) disable iff (!rst_n)
    retimed_q && (reopen || replay) |-> guard_recovery_clear_i);

  settle_drives_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
    guard_recovery_settle_i |-> !recovery_seq_cmd_o[0].valid && !recovery_seq_cmd_o[1].valid);

  one_step_a_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {precharge, reopen, replay, close}
  ));

  held_while_active :
  assert property (@(posedge clk) disable iff (!rst_n)
    recovery_seq_active_o |-> recovery_sched_hold_o);

  // Only a RD or WR retiring restarts the retry count
  retries_kept_without_column :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      retries_q != '0
  ) |-> $past(
      window_recovery_column_retired_i
  ));

  failure_record_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    (recovery_log_event_o.valid && (recovery_log_event_o.kind == EVT_REPLAY_FAIL))
    |-> recovery_seq_failed_o && !$past(
      recovery_seq_failed_o
  ));

  // PHY data errors come only at the end of settle, never with the failure
  // record, and never after the failure
  phy_record_in_settle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (recovery_log_event_o.valid && (recovery_log_event_o.kind == EVT_PHY_DATA))
    |-> (state_q == SETTLE) && !recovery_seq_failed_o);

  records_never_meet :
  assert property (@(posedge clk) disable iff (!rst_n) !(fail_now && phy_data));

  beat_fire_holds :
  assert property (@(posedge clk) disable iff (!rst_n) beat_fire |-> recovery_sched_hold_o);

  no_precharge_on_fresh_beat_error :
  assert property (@(posedge clk) disable iff (!rst_n) beat_error |-> !precharge);

  // A beat error starts the recovery from the first one, and settle waits
  // for the last one
  later_beat_error_keeps_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    (beat_armed_q && (beat_start_q != '0)) |=> (beat_start_q == $past(
      beat_start_q
  ) - 8'd1));

  settle_not_before_start :
  assert property (@(posedge clk) disable iff (!rst_n) beat_armed_q |-> (beat_wait_q >= beat_start_q));

  // Retirement stops in cycle A, one cycle before the beat error fires
  beat_stop_in_cycle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (beat_fire && (state_q == RUN) && (regs_recovery_window_i != '0)) |-> $past(
      recovery_window_stop_o
  ));

  // State flag copies
  state_flags_match_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (running_q == (state_q == RUN)) && (failing_q == (state_q == FAILING))
    && (failed_q == (state_q == FAILED)) && (in_settle_q == (state_q == SETTLE))
    && (in_reopen_q == (state_q == REOPEN)) && (in_replay_q == (state_q == REPLAY))
    && (in_close_q == (state_q == CLOSE)) && (in_resume_q == (state_q == RESUME)));

endmodule

bind mch_phy_recovery mch_phy_recovery_chk u_chk (
    .state_q(state_q),
    .*
);
