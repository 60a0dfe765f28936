// Cover points of the alert recovery steps
module mch_phy_recovery_cov (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] state_q,
    input logic       alert_event,
    input logic       precharge,
    input logic       reopen,
    input logic       replay,
    input logic       close,
    input logic       stuck,
    input logic       retry_failed,
    input logic       fail_now,
    input logic       last_close_q,
    input logic       window_recovery_replay_done_i
);

  // The sequencer is running normally in state 0
  localparam logic [2:0] RUNNING = 3'd0;

  // Steps in order
  c_recovery_started :
  cover property (@(posedge clk) disable iff (!rst_n) alert_event && (state_q == RUNNING));

  c_recovery_precharge :
  cover property (@(posedge clk) disable iff (!rst_n) precharge);

  c_recovery_reopen :
  cover property (@(posedge clk) disable iff (!rst_n) reopen);

  c_recovery_replay :
  cover property (@(posedge clk) disable iff (!rst_n) replay);

  c_recovery_close :
  cover property (@(posedge clk) disable iff (!rst_n) close);

  c_recovery_replay_ends_closed :
  cover property (@(posedge clk) disable iff (!rst_n)
      window_recovery_replay_done_i && last_close_q && (state_q != RUNNING));

  c_recovery_resumed :
  cover property (@(posedge clk) disable iff (!rst_n)
      (state_q != RUNNING) ##1 (state_q == RUNNING));

  // Second alert and failure
  c_alert_during_recovery :
  cover property (@(posedge clk) disable iff (!rst_n) alert_event && (state_q != RUNNING));

  c_retry_limit_reached :
  cover property (@(posedge clk) disable iff (!rst_n) retry_failed);

  c_alert_stuck :
  cover property (@(posedge clk) disable iff (!rst_n) stuck);

  c_subchannel_failed :
  cover property (@(posedge clk) disable iff (!rst_n) fail_now);

endmodule

bind mch_phy_recovery mch_phy_recovery_cov u_cov (.*);
