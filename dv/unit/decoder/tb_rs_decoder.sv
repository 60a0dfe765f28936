// Syndrome unit feeding the decoder, with flat ports for cocotb
module tb_rs_decoder
  import mch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  tb_failed_valid_i,
    input logic [CHIP_IDX_W-1:0] tb_failed_chip_i,

    input logic                              tb_half_valid_i,
    input logic [             RET_IDX_W-1:0] tb_half_ret_slot_i,
    input logic                              tb_half_index_i,
    input logic                              tb_half_straddles_i,
    input logic [BEATS_PER_CYCLE*BEAT_W-1:0] tb_half_beats_i,

    output logic                                  syn_tb_valid_o,
    output logic                                  syn_tb_half_o,
    output logic [CODEWORDS_PER_HALF*2*SYM_W-1:0] syn_tb_syndrome_o,

    output logic                   dec_tb_valid_o,
    output logic [  RET_IDX_W-1:0] dec_tb_ret_slot_o,
    output logic                   dec_tb_half_o,
    output logic [HALF_DATA_W-1:0] dec_tb_data_o,
    output logic [            1:0] dec_tb_status_o,
    output logic [ CHIP_IDX_W-1:0] dec_tb_chip_o
);

  mch_failed_chip_t   regs_syn_failed_chip;
  mch_rd_half_t       phy_syn_half;
  mch_rd_half_t       syn_dec_half;
  mch_half_syndrome_t syn_dec_syndrome;
  mch_failed_chip_t   syn_dec_failed_chip;
  mch_dec_half_t      dec_ret_half;

  // Inputs
  assign regs_syn_failed_chip.valid = tb_failed_valid_i;
  assign regs_syn_failed_chip.chip  = tb_failed_chip_i;
  assign phy_syn_half.valid         = tb_half_valid_i;
  assign phy_syn_half.ret_slot      = tb_half_ret_slot_i;
  assign phy_syn_half.half          = tb_half_index_i;
  assign phy_syn_half.straddles     = tb_half_straddles_i;
  assign phy_syn_half.beats         = tb_half_beats_i;

  mch_rs_syndrome u_syndrome (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_syn_failed_chip_i(regs_syn_failed_chip),
      .phy_syn_half_i        (phy_syn_half),
      .syn_dec_half_o        (syn_dec_half),
      .syn_dec_syndrome_o    (syn_dec_syndrome),
      .syn_dec_failed_chip_o (syn_dec_failed_chip)
  );

  mch_rs_decoder u_decoder (
      .clk                  (clk),
      .rst_n                (rst_n),
      .syn_dec_half_i       (syn_dec_half),
      .syn_dec_syndrome_i   (syn_dec_syndrome),
      .syn_dec_failed_chip_i(syn_dec_failed_chip),
      .dec_ret_half_o       (dec_ret_half)
  );

  // Outputs
  assign syn_tb_valid_o    = syn_dec_half.valid;
  assign syn_tb_half_o     = syn_dec_half.half;
  assign syn_tb_syndrome_o = syn_dec_syndrome;
  assign dec_tb_valid_o    = dec_ret_half.valid;
  assign dec_tb_ret_slot_o = dec_ret_half.ret_slot;
  assign dec_tb_half_o     = dec_ret_half.half;
  assign dec_tb_data_o     = dec_ret_half.data;
  assign dec_tb_status_o   = dec_ret_half.status;
  assign dec_tb_chip_o     = dec_ret_half.chip;

endmodule
