// Checker for mch_rs_decoder
module mch_rs_decoder_chk
  import mch_pkg::*;
#(
    parameter int LATENCY = 2
) (
    input logic             clk,
    input logic             rst_n,
    input mch_failed_chip_t syn_dec_failed_chip_i,
    input mch_rd_half_t     syn_dec_half_i,
    input mch_dec_half_t    dec_ret_half_o
);

  fixed_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    syn_dec_half_i.valid |-> ##LATENCY dec_ret_half_o.valid
                             && dec_ret_half_o.ret_slot == $past(
      syn_dec_half_i.ret_slot, LATENCY
  ) && dec_ret_half_o.half == $past(
      syn_dec_half_i.half, LATENCY
  ));

  no_extra_output_a :
  assert property (@(posedge clk) disable iff (!rst_n) dec_ret_half_o.valid |-> $past(
      syn_dec_half_i.valid, LATENCY
  ));

  half_one_follows_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    syn_dec_half_i.valid && !syn_dec_half_i.half
    |=> syn_dec_half_i.valid && syn_dec_half_i.half
        && syn_dec_half_i.ret_slot == $past(
      syn_dec_half_i.ret_slot
  ));

  half_zero_carries_no_status_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_ret_half_o.valid && !dec_ret_half_o.half
    |-> dec_ret_half_o.status == LINE_CLEAN && dec_ret_half_o.chip == '0);

  chip_only_when_corrected_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_ret_half_o.valid && dec_ret_half_o.status != LINE_CORRECTED |-> dec_ret_half_o.chip == '0);

  corrected_chip_exists_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_ret_half_o.valid && dec_ret_half_o.status == LINE_CORRECTED
    |-> dec_ret_half_o.chip < CHIP_IDX_W'(NUM_CHIPS));

  clean_line_has_no_syndrome_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_ret_half_o.valid && dec_ret_half_o.status == LINE_CLEAN |-> dec_ret_half_o.syndrome == '0);

  error_line_has_syndrome_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_ret_half_o.valid && dec_ret_half_o.status != LINE_CLEAN
    |-> (dec_ret_half_o.syndrome.s0 != '0) || (dec_ret_half_o.syndrome.s1 != '0));

  // Both halves of a burst come with the same failed chip, and a corrected
  // line with a failed chip names that chip
  mode_kept_for_half_one_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    syn_dec_half_i.valid && syn_dec_half_i.half |-> syn_dec_failed_chip_i == $past(
      syn_dec_failed_chip_i
  ));

  erasure_names_failed_chip_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_ret_half_o.valid && dec_ret_half_o.status == LINE_CORRECTED
    && $past(
      syn_dec_failed_chip_i.valid && syn_dec_half_i.valid && !syn_dec_half_i.half, LATENCY + 1
  ) && $past(
      syn_dec_failed_chip_i.chip < CHIP_IDX_W'(NUM_CHIPS), LATENCY + 1
  ) |-> dec_ret_half_o.chip == $past(
      syn_dec_failed_chip_i.chip, LATENCY + 1
  ));

endmodule

bind mch_rs_decoder mch_rs_decoder_chk #(.LATENCY(DECODER_LATENCY)) u_chk (.*);
