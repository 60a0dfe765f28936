// RS(10,8) encoder, all eight codewords of a line in one cycle
module mch_rs_encoder
  import mch_pkg::*;
  import mch_rs_tables_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       wbuf_enc_valid_i,
    input  logic                       wbuf_enc_poison_i,
    input  logic          [LINE_W-1:0] wbuf_enc_line_i,
    output mch_wr_burst_t              enc_phy_burst_o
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

  mch_burst_t burst;
  logic       valid_q;
  mch_burst_t burst_q;

  always_comb begin
    for (int k = 0; k < CODEWORDS; k++) begin
      logic [NUM_CHIPS-1:0][SYM_W-1:0] codeword;
      for (int i = 0; i < DATA_CHIPS; i++) begin
        codeword[i] = wbuf_enc_line_i[SYM_W*(DATA_CHIPS*k+i)+:SYM_W];
      end
      codeword[DATA_CHIPS]   = '0;
      codeword[DATA_CHIPS+1] = '0;
      for (int i = 0; i < DATA_CHIPS; i++) begin
        codeword[DATA_CHIPS] ^= mul_pow(codeword[i], int'(ENC_CHECK_LOG[i][0]));
        codeword[DATA_CHIPS+1] ^= mul_pow(codeword[i], int'(ENC_CHECK_LOG[i][1]));
      end

      if (wbuf_enc_poison_i) begin
        for (int c = 0; c < NUM_CHIPS; c++) begin
          codeword[c] = POISON_WORD[k][c];
        end
      end

      // Low nibbles on the even beat, high nibbles on the odd beat
      for (int c = 0; c < NUM_CHIPS; c++) begin
        burst[2*k][NIBBLE_W*c+:NIBBLE_W]   = codeword[c][NIBBLE_W-1:0];
        burst[2*k+1][NIBBLE_W*c+:NIBBLE_W] = codeword[c][SYM_W-1:NIBBLE_W];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= wbuf_enc_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (wbuf_enc_valid_i) begin
      burst_q <= burst;
    end
  end

  assign enc_phy_burst_o = '{valid: valid_q, burst: burst_q};

endmodule
