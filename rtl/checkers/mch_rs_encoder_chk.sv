// Checker for mch_rs_encoder
module mch_rs_encoder_chk
  import mch_pkg::*;
  import mch_rs_tables_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          wbuf_enc_valid_i,
    input logic          wbuf_enc_poison_i,
    input mch_wr_burst_t enc_phy_burst_o
);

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

  function automatic logic [SYM_W-1:0] symbol_of(mch_burst_t burst, int k, int c);
    return {burst[2*k+1][NIBBLE_W*c+:NIBBLE_W], burst[2*k][NIBBLE_W*c+:NIBBLE_W]};
  endfunction

  function automatic logic is_codeword(mch_burst_t burst);
    logic ok;
    ok = 1'b1;
    for (int k = 0; k < CODEWORDS; k++) begin
      logic [SYM_W-1:0] s1;
      logic [SYM_W-1:0] s2;
      s1 = '0;
      s2 = '0;
      for (int c = 0; c < NUM_CHIPS; c++) begin
        s1 ^= mul_pow(symbol_of(burst, k, c), NUM_CHIPS - 1 - c);
        s2 ^= mul_pow(symbol_of(burst, k, c), 2 * (NUM_CHIPS - 1 - c));
      end
      ok &= (s1 == '0) && (s2 == '0);
    end
    return ok;
  endfunction

  function automatic logic is_poison(mch_burst_t burst);
    logic ok;
    ok = 1'b1;
    for (int k = 0; k < CODEWORDS; k++) begin
      for (int c = 0; c < NUM_CHIPS; c++) begin
        ok &= (symbol_of(burst, k, c) == POISON_WORD[k][c]);
      end
    end
    return ok;
  endfunction

  one_cycle_a :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> enc_phy_burst_o.valid == $past(
      wbuf_enc_valid_i
  ));

  clean_burst_is_codeword_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    wbuf_enc_valid_i && !wbuf_enc_poison_i |=> is_codeword(
      enc_phy_burst_o.burst
  ));

  poisoned_burst_is_pattern_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    wbuf_enc_valid_i && wbuf_enc_poison_i |=> is_poison(
      enc_phy_burst_o.burst
  ));

endmodule

bind mch_rs_encoder mch_rs_encoder_chk u_chk (.*);
