// Syndromes of the four codewords in each half burst, and the failed chip
// that the burst decodes with
module mch_rs_syndrome
  import mch_pkg::*;
  import mch_rs_tables_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  mch_failed_chip_t   regs_syn_failed_chip_i,
    input  mch_rd_half_t       phy_syn_half_i,
    output mch_rd_half_t       syn_dec_half_o,
    output mch_half_syndrome_t syn_dec_syndrome_o,
    output mch_failed_chip_t   syn_dec_failed_chip_o
);

  // x * alpha^power, an XOR network for a constant power
  function automatic logic [SYM_W-1:0] mul_pow(logic [SYM_W-1:0] value, int power);
    logic [SYM_W-1:0] product;
    product = '0;
    for (int b = 0; b < SYM_W; b++) begin
      if (value[b]) begin
        product ^= GF_EXP[(power+b)%GF_ORDER];
      end
    end
    return product;
  endfunction

  mch_half_syndrome_t syndrome;
  logic               valid_q;
  mch_rd_half_t       half_q;
  mch_half_syndrome_t syndrome_q;
  mch_failed_chip_t   failed_chip_previous_q;
  mch_failed_chip_t   failed_chip_older_q;
  mch_failed_chip_t   failed_chip;
  mch_failed_chip_t   failed_chip_q;

  always_comb begin
    for (int j = 0; j < CODEWORDS_PER_HALF; j++) begin
      syndrome.syndrome[j] = '0;
      for (int c = 0; c < NUM_CHIPS; c++) begin
        logic [SYM_W-1:0] symbol;
        symbol = {
          phy_syn_half_i.beats[2*j+1][NIBBLE_W*c+:NIBBLE_W],
          phy_syn_half_i.beats[2*j][NIBBLE_W*c+:NIBBLE_W]
        };
        syndrome.syndrome[j][0] ^= mul_pow(symbol, NUM_CHIPS - 1 - c);
        syndrome.syndrome[j][1] ^= mul_pow(symbol, 2 * (NUM_CHIPS - 1 - c));
      end
    end
  end

  // Failed chip at the first beat. FAILED_CHIP is live from the register
  // file, so a burst takes the value of the cycle in which its first beat
  // arrived, which is the cycle before half 0 gets here, or two cycles
  // before when half 0 straddles two cycles of lanes. Half 1 follows in the
  // next cycle and keeps the mode of half 0.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_chip_previous_q <= '0;
      failed_chip_older_q    <= '0;
    end else begin
      failed_chip_previous_q <= regs_syn_failed_chip_i;
      failed_chip_older_q    <= failed_chip_previous_q;
    end
  end

  always_comb begin
    if (phy_syn_half_i.half) begin
      failed_chip = failed_chip_q;
    end else if (phy_syn_half_i.straddles) begin
      failed_chip = failed_chip_older_q;
    end else begin
      failed_chip = failed_chip_previous_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q       <= 1'b0;
      failed_chip_q <= '0;
    end else begin
      valid_q <= phy_syn_half_i.valid;
      if (phy_syn_half_i.valid) begin
        failed_chip_q <= failed_chip;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (phy_syn_half_i.valid) begin
      half_q     <= phy_syn_half_i;
      syndrome_q <= syndrome;
    end
  end

  always_comb begin
    syn_dec_half_o       = half_q;
    syn_dec_half_o.valid = valid_q;
  end
  assign syn_dec_syndrome_o    = syndrome_q;
  assign syn_dec_failed_chip_o = failed_chip_q;

endmodule
