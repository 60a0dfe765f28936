// Cover points of the refresh engine
module mch_refresh_cov
  import mch_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input mch_refresh_cfg_t regs_ref_cfg_i,
    input logic             round_open_q,
    input mch_ref_req_t     ref_sched_req_o
);

  c_mode_changed_in_same_bank_round :
  cover property (@(posedge clk) disable iff (!rst_n) round_open_q && $changed(
      regs_ref_cfg_i.same_bank
  ));

  c_refresh_forced :
  cover property (@(posedge clk) disable iff (!rst_n)
      ref_sched_req_o.valid && ref_sched_req_o.force_now);

  c_rfm_requested :
  cover property (@(posedge clk) disable iff (!rst_n) ref_sched_req_o.valid && ref_sched_req_o.rfm);

endmodule

bind mch_refresh mch_refresh_cov u_cov (.*);
