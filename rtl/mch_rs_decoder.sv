// Chipkill decoder, four RS(10,8) codewords per cycle. The first stage finds,
// for each codeword, the chip that its syndromes point to (or solves the failed
// chip as an erasure) and corrects the data. The second stage folds the half
// into a burst summary, and with half 1 it applies the same-chip rule across
// all eight codewords and gives the line status. Every half takes the same two
// cycles, corrected or not.
module mch_rs_decoder
  import mch_pkg::*;
  import mch_rs_tables_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  mch_rd_half_t       syn_dec_half_i,
    input  mch_half_syndrome_t syn_dec_syndrome_i,
    input  mch_failed_chip_t   syn_dec_failed_chip_i,
    output mch_dec_half_t      dec_ret_half_o
);

  localparam int DECODER_LATENCY = 2;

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

  localparam int HALF_CW_W = $clog2(CODEWORDS_PER_HALF);

  typedef struct packed {
    logic [NUM_CHIPS-1:0] located;
    logic                 nonzero;
    logic                 unlocatable;
    logic                 erasure_fail;
    logic                 poison;
  } summary_t;

  // First codeword of a half whose syndromes are not both zero
  typedef struct packed {
    logic [HALF_CW_W-1:0] codeword;
    logic [SYM_W-1:0]     s1;
    logic [SYM_W-1:0]     s0;
  } first_error_t;

  // Failed chip of the burst, taken at its first beat. A chip number past
  // the last chip marks nothing.
  mch_failed_chip_t failed_chip;
  logic             erasure;

  assign failed_chip = syn_dec_failed_chip_i;
  assign erasure = failed_chip.valid && (failed_chip.chip < CHIP_IDX_W'(NUM_CHIPS));

  // Locate and correct
  logic         [CODEWORDS_PER_HALF-1:0][ NUM_CHIPS-1:0] consistent;
  logic         [CODEWORDS_PER_HALF-1:0][ NUM_CHIPS-1:0] located;
  logic         [CODEWORDS_PER_HALF-1:0][DATA_CHIPS-1:0] repair;
  logic         [       HALF_DATA_W-1:0]                 corrected_data;
  summary_t                                              half_summary;
  first_error_t                                          half_first;

  always_comb begin
    half_summary = '0;
    half_summary.poison = 1'b1;
    for (int j = 0; j < CODEWORDS_PER_HALF; j++) begin
      logic [  SYM_W-1:0] s1;
      logic [  SYM_W-1:0] s2;
      logic [2*SYM_W-1:0] poison_syndrome;
      s1 = syn_dec_syndrome_i.syndrome[j][0];
      s2 = syn_dec_syndrome_i.syndrome[j][1];

      for (int i = 0; i < NUM_CHIPS; i++) begin
        consistent[j][i] = (s2 == mul_pow(s1, NUM_CHIPS - 1 - i));
        located[j][i]    = consistent[j][i] && (s1 != '0);
      end

      for (int i = 0; i < DATA_CHIPS; i++) begin
        repair[j][i] = erasure ? (failed_chip.chip == CHIP_IDX_W'(i)) : located[j][i];
      end

      for (int i = 0; i < DATA_CHIPS; i++) begin
        logic [SYM_W-1:0] symbol;
        logic [SYM_W-1:0] error;
        symbol = {
          syn_dec_half_i.beats[2*j+1][NIBBLE_W*i+:NIBBLE_W],
          syn_dec_half_i.beats[2*j][NIBBLE_W*i+:NIBBLE_W]
        };
        error = mul_pow(s1, GF_ORDER - (NUM_CHIPS - 1 - i));
        corrected_data[SYM_W*(DATA_CHIPS*j+i)+:SYM_W] = repair[j][i] ? symbol ^ error : symbol;
      end

      poison_syndrome = syn_dec_half_i.half ?
          {POISON_SYNDROME[CODEWORDS_PER_HALF+j][0], POISON_SYNDROME[CODEWORDS_PER_HALF+j][1]} :
          {POISON_SYNDROME[j][0], POISON_SYNDROME[j][1]};

      half_summary.located |= located[j];
      half_summary.nonzero |= (s1 != '0) || (s2 != '0);
      half_summary.unlocatable |= ((s1 != '0) || (s2 != '0)) && (located[j] == '0);
      for (int i = 0; i < NUM_CHIPS; i++) begin
        if (erasure && (failed_chip.chip == CHIP_IDX_W'(i)) && !consistent[j][i]) begin
          half_summary.erasure_fail = 1'b1;
        end
      end
      half_summary.poison &= ({s1, s2} == poison_syndrome);
    end

  end

  // Syndromes for the error log
  always_comb begin
    half_first = '0;
    for (int j = CODEWORDS_PER_HALF - 1; j >= 0; j--) begin
      if (syn_dec_syndrome_i.syndrome[j] != '0) begin
        half_first = '{
            codeword: HALF_CW_W'(j),
            s1: syn_dec_syndrome_i.syndrome[j][1],
            s0: syn_dec_syndrome_i.syndrome[j][0]
        };
      end
    end
  end

  // Stage 1
  logic                           valid_s1;
  logic         [  RET_IDX_W-1:0] ret_slot_s1;
  logic                           half_s1;
  logic         [HALF_DATA_W-1:0] data_s1;
  logic                           erasure_s1;
  logic         [ CHIP_IDX_W-1:0] failed_chip_s1;
  summary_t                       summary_s1;
  first_error_t                   first_error_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= syn_dec_half_i.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (syn_dec_half_i.valid) begin
      ret_slot_s1    <= syn_dec_half_i.ret_slot;
      half_s1        <= syn_dec_half_i.half;
      data_s1        <= corrected_data;
      erasure_s1     <= erasure;
      failed_chip_s1 <= failed_chip.chip;
      summary_s1     <= half_summary;
      first_error_s1 <= half_first;
    end
  end

  // Burst rule
  summary_t                             first_half_q;
  first_error_t                         first_error_q;
  summary_t                             burst;
  logic                                 several_chips;
  logic                [CHIP_IDX_W-1:0] located_chip;
  mch_line_status_e                     line_status;
  logic                [CHIP_IDX_W-1:0] line_chip;
  mch_event_syndrome_t                  line_syndrome;

  always_ff @(posedge clk) begin
    if (valid_s1 && !half_s1) begin
      first_half_q  <= summary_s1;
      first_error_q <= first_error_s1;
    end
  end

  always_comb begin
    burst.located      = first_half_q.located | summary_s1.located;
    burst.nonzero      = first_half_q.nonzero | summary_s1.nonzero;
    burst.unlocatable  = first_half_q.unlocatable | summary_s1.unlocatable;
    burst.erasure_fail = first_half_q.erasure_fail | summary_s1.erasure_fail;
    burst.poison       = first_half_q.poison & summary_s1.poison;

    several_chips      = (burst.located & (burst.located - NUM_CHIPS'(1))) != '0;
    located_chip       = '0;
    for (int i = 0; i < NUM_CHIPS; i++) begin
      if (burst.located[i]) begin
        located_chip |= CHIP_IDX_W'(i);
      end
    end

    line_syndrome = '0;
    if (first_half_q.nonzero) begin
      line_syndrome = '{
          codeword: {1'b0, first_error_q.codeword},
          s1: first_error_q.s1,
          s0: first_error_q.s0
      };
    end else if (summary_s1.nonzero) begin
      line_syndrome = '{
          codeword: {1'b1, first_error_s1.codeword},
          s1: first_error_s1.s1,
          s0: first_error_s1.s0
      };
    end

    line_status = LINE_CLEAN;
    line_chip   = '0;
    if (burst.poison) begin
      line_status = LINE_POISON;
    end else if (!burst.nonzero) begin
      line_status = LINE_CLEAN;
    end else if (erasure_s1) begin
      line_status = burst.erasure_fail ? LINE_UNCORRECTABLE : LINE_CORRECTED;
      line_chip   = burst.erasure_fail ? '0 : failed_chip_s1;
    end else if (burst.unlocatable || several_chips) begin
      line_status = LINE_UNCORRECTABLE;
    end else begin
      line_status = LINE_CORRECTED;
      line_chip   = located_chip;
    end
  end

  // Stage 2
  logic          valid_s2;
  mch_dec_half_t half_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      half_s2 <= '{
          valid: 1'b1,
          ret_slot: ret_slot_s1,
          half: half_s1,
          data: data_s1,
          status: half_s1 ? line_status : LINE_CLEAN,
          chip: half_s1 ? line_chip : '0,
          erasure: half_s1 && erasure_s1,
          syndrome: half_s1 ? line_syndrome : '0
      };
    end
  end

  always_comb begin
    dec_ret_half_o       = half_s2;
    dec_ret_half_o.valid = valid_s2;
  end

endmodule
