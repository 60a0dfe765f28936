// Checker for mch_rs_syndrome
module mch_rs_syndrome_chk
  import mch_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input mch_failed_chip_t regs_syn_failed_chip_i,
    input mch_rd_half_t     phy_syn_half_i,
    input mch_rd_half_t     syn_dec_half_o,
    input mch_failed_chip_t syn_dec_failed_chip_o
);

  // Halves of a burst arrive in consecutive cycles, half 0 first
  half_one_follows_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_syn_half_i.valid && !phy_syn_half_i.half
    |=> phy_syn_half_i.valid && phy_syn_half_i.half
        && phy_syn_half_i.ret_slot == $past(
      phy_syn_half_i.ret_slot
  ));

  half_one_preceded_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_syn_half_i.valid && phy_syn_half_i.half
    |-> $past(
      phy_syn_half_i.valid && !phy_syn_half_i.half
  ));

  one_cycle_a :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> syn_dec_half_o.valid == $past(
      phy_syn_half_i.valid
  ));

  fields_follow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_syn_half_i.valid |=> syn_dec_half_o.ret_slot == $past(
      phy_syn_half_i.ret_slot
  ) && syn_dec_half_o.half == $past(
      phy_syn_half_i.half
  ));

  // A burst decodes with FAILED_CHIP as it stood in the cycle of its first
  // beat, one cycle before half 0 gets here or two when it straddles
  mode_from_first_beat_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_syn_half_i.valid && !phy_syn_half_i.half && !phy_syn_half_i.straddles
    |=> syn_dec_failed_chip_o == $past(
      regs_syn_failed_chip_i, 2
  ));

  mode_from_first_beat_straddling_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_syn_half_i.valid && !phy_syn_half_i.half && phy_syn_half_i.straddles
    |=> syn_dec_failed_chip_o == $past(
      regs_syn_failed_chip_i, 3
  ));

  mode_kept_for_half_one_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_syn_half_i.valid && phy_syn_half_i.half
    |=> syn_dec_failed_chip_o == $past(
      syn_dec_failed_chip_o
  ));

endmodule

bind mch_rs_syndrome mch_rs_syndrome_chk u_chk (.*);
