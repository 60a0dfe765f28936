// Cover points of the line status leaving the decoder
module mch_rs_decoder_cov
  import mch_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input mch_failed_chip_t syn_dec_failed_chip_i,
    input mch_dec_half_t    dec_ret_half_o
);

  logic decoded;
  assign decoded = dec_ret_half_o.valid;

  c_line_corrected :
  cover property (@(posedge clk) disable iff (!rst_n)
      decoded && (dec_ret_half_o.status == LINE_CORRECTED) && !dec_ret_half_o.erasure);

  c_line_erased :
  cover property (@(posedge clk) disable iff (!rst_n)
      decoded && dec_ret_half_o.erasure && (dec_ret_half_o.status != LINE_UNCORRECTABLE));

  c_line_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n)
      decoded && (dec_ret_half_o.status == LINE_UNCORRECTABLE) && !dec_ret_half_o.erasure);

  c_second_chip_with_erasure :
  cover property (@(posedge clk) disable iff (!rst_n)
      decoded && (dec_ret_half_o.status == LINE_UNCORRECTABLE) && dec_ret_half_o.erasure);

  c_line_poison_pattern :
  cover property (@(posedge clk) disable iff (!rst_n)
      decoded && (dec_ret_half_o.status == LINE_POISON));

endmodule

bind mch_rs_decoder mch_rs_decoder_cov u_cov (.*);
