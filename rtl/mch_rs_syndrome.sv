// Syndromes of the four codewords in each half burst
module mch_rs_syndrome
  import mch_pkg::*;
  import mch_rs_tables_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  mch_rd_half_t       phy_syn_half_i,
    output mch_rd_half_t       syn_dec_half_o,
    output mch_half_syndrome_t syn_dec_syndrome_o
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= phy_syn_half_i.valid;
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
  assign syn_dec_syndrome_o = syndrome_q;

endmodule
