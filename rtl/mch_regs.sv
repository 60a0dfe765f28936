// APB register file and init command table. Every access completes without
// wait states. We decode the slave error, the pulses to the error log and the
// register a write selects in the setup phase and register them, so the access
// phase works from flops, and writes land at the end of the access phase.
// Read data is muxed in two steps: each block of 64 words is muxed by the low
// address bits and registered in the setup phase, and the access phase picks
// one registered word by a registered block select.
// Configuration leaves as the packed structs of mch_pkg. The interrupt, the
// status counters and the error-log registers sit in mch_regs_status, and the
// host and pool registers in mch_regs_host.
module mch_regs
  import mch_pkg::*;
#(
    parameter int NUM_HOSTS = 16,
    parameter int NUM_CHANNELS = 2,
    parameter int QUEUE_DEPTH = 32,
    localparam int NUM_PORTS = NUM_CHANNELS,
    localparam int NUM_SUBCH = NUM_CHANNELS * SUBCH_PER_CHANNEL
) (
    input logic clk,
    input logic rst_n,

    // APB
    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    input  logic [APB_ADDR_W-1:0] apb_paddr_i,
    input  logic [APB_DATA_W-1:0] apb_pwdata_i,
    output logic [APB_DATA_W-1:0] apb_prdata_o,
    output logic                  apb_pready_o,
    output logic                  apb_pslverr_o,
    output logic                  regs_cpu_irq_o,

    // Configuration
    output mch_timing_cfg_t                                  regs_timing_o,
    output logic                                             regs_sub_retime_o,
    output mch_map_cfg_t                                     regs_map_o,
    output logic                                             regs_map_write_o,
    output mch_pool_cfg_t                                    regs_pool_o,
    output mch_ingress_cfg_t                                 regs_ingress_o,
    output mch_arb_cfg_t                                     regs_arb_o,
    output mch_sched_cfg_t                                   regs_sched_o,
    output mch_refresh_cfg_t                                 regs_refresh_o,
    output mch_scrub_cfg_t                                   regs_scrub_o,
    output mch_errlog_cfg_t                                  regs_log_cfg_o,
    output mch_rh_cfg_t                                      regs_rh_o,
    output mch_raa_cfg_t                                     regs_raa_o,
    output logic             [          7:0]                 regs_replay_window_o,
    output mch_failed_chip_t [NUM_SUBCH-1:0]                 regs_failed_chip_o,
    output logic                                             regs_init_start_o,
    output logic             [ INIT_IDX_W:0]                 regs_init_length_o,
    input  logic             [NUM_SUBCH-1:0][INIT_IDX_W-1:0] sub_regs_init_index_i,
    output mch_init_entry_t  [NUM_SUBCH-1:0]                 regs_sub_init_entry_o,

    // Status
    input mch_sub_status_t [NUM_SUBCH-1:0] sub_regs_status_i,
    input logic [NUM_PORTS-1:0][MAX_HOSTS-1:0][CREDIT_W-1:0] ingress_regs_pending_i,

    // Alert recovery
    output logic [RETRY_LIMIT_W-1:0] regs_retry_limit_o,
    output logic [READ_MARGIN_W-1:0] regs_read_margin_o,
    input  logic [    NUM_SUBCH-1:0] sub_regs_failed_i,
    input  logic [    NUM_SUBCH-1:0] sub_regs_alert_i,

    // Error log
    input logic [NUM_SUBCH-1:0][NUM_CHIPS-1:0][CHIP_COUNT_W-1:0] log_regs_chip_errors_i,
    input mch_failed_chip_t [NUM_SUBCH-1:0] log_regs_mark_i,
    input logic [NUM_SUBCH-1:0][OVERFLOW_W-1:0] log_regs_overflow_i,
    input logic log_regs_record_valid_i,
    input mch_record_t log_regs_record_i,
    input logic [ADDR_W-1:0] log_regs_record_line_i,
    input logic [RECORD_COUNT_W-1:0] log_regs_record_count_i,
    input logic [LOST_COUNT_W-1:0] log_regs_lost_i,
    input logic log_regs_record_added_i,
    output logic regs_log_pop_o,
    output logic [NUM_SUBCH-1:0][NUM_CHIPS-1:0] regs_log_count_clear_o
);

  localparam int WORD_W = APB_ADDR_W - 2;
  localparam int TIMING_REGS = TIMING_NCK_REGS + 1;
  localparam int MAP_FIELDS_PER_REG = 4;
  localparam int SUBCH_INDEX_W = $clog2(NUM_SUBCH);
  localparam int TIMING_SLOTS = 32;
  localparam int MAP_SEL_REGS = 8;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4D43_0001;

  // Word offsets (byte offset / 4)
  localparam logic [WORD_W-1:0] ID_WORD = WORD_W'('h000 >> 2);
  localparam logic [WORD_W-1:0] CTRL_WORD = WORD_W'('h004 >> 2);
  localparam logic [WORD_W-1:0] STATUS_WORD = WORD_W'('h008 >> 2);
  localparam logic [WORD_W-1:0] INIT_LENGTH_WORD = WORD_W'('h014 >> 2);
  localparam logic [WORD_W-1:0] REPLAY_WINDOW_WORD = WORD_W'('h018 >> 2);
  localparam logic [WORD_W-1:0] DEBT_LIMIT_WORD = WORD_W'('h01C >> 2);
  localparam logic [WORD_W-1:0] WATERMARK_WORD = WORD_W'('h020 >> 2);
  localparam logic [WORD_W-1:0] SCHED_AGE_CAP_WORD = WORD_W'('h024 >> 2);
  localparam logic [WORD_W-1:0] REFRESH_DEBT_WORD = WORD_W'('h02C >> 2);
  localparam logic [WORD_W-1:0] ERROR_THRESHOLD_WORD = WORD_W'('h078 >> 2);
  localparam logic [WORD_W-1:0] SCRUB_CTRL_WORD = WORD_W'('h080 >> 2);
  localparam logic [WORD_W-1:0] SCRUB_PERIOD_WORD = WORD_W'('h084 >> 2);
  localparam logic [WORD_W-1:0] SCRUB_ROWS_WORD = WORD_W'('h088 >> 2);
  localparam logic [WORD_W-1:0] RH_CTRL_WORD = WORD_W'('h0D0 >> 2);
  localparam logic [WORD_W-1:0] RH_LIMIT_WORD = WORD_W'('h0D4 >> 2);
  localparam logic [WORD_W-1:0] RH_CLEAR_PERIOD_WORD = WORD_W'('h0D8 >> 2);
  localparam logic [WORD_W-1:0] RAA_THRESHOLDS_WORD = WORD_W'('h0DC >> 2);
  localparam logic [WORD_W-1:0] RAA_REF_DECREMENT_WORD = WORD_W'('h0E0 >> 2);
  localparam logic [WORD_W-1:0] RETRY_LIMIT_WORD = WORD_W'('h0C0 >> 2);
  localparam logic [WORD_W-1:0] READ_MARGIN_WORD = WORD_W'('h0C8 >> 2);
  localparam int FAILED_CHIP_BASE = 'h040 >> 2;
  localparam int TIMING_BASE = 'h100 >> 2;
  localparam int MAP_SEL_BASE = 'h200 >> 2;
  localparam int INIT_BASE = 'h1000 >> 2;

  // Reset values
  // The other reset values are in the package, which the subchannel's
  // configuration copies share.
  localparam mch_sched_cfg_t SCHED_RESET = sched_cfg_reset(QUEUE_DEPTH);
  localparam logic [QIDX_W:0] WR_HIGH_RESET = SCHED_RESET.wr_high;
  localparam logic [QIDX_W:0] WR_LOW_RESET = SCHED_RESET.wr_low;

  // With two channels the reset map takes channel, subchannel and bank group
  // from address bits 0 to 4, the column from bits 5 to 11, and bank and row
  // from bit 12 up. One channel drops the channel bit and moves every other
  // field down by one, and its channel field selects 63, a constant zero.
  localparam int CHANNEL_BITS = (NUM_CHANNELS > 1) ? 1 : 0;

  function automatic logic [MAP_SEL_W-1:0] map_reset(int field);
    if (field == MAP_CHANNEL && CHANNEL_BITS == 0) begin
      return '1;
    end else if (field < MAP_BANK) begin
      return MAP_SEL_W'(field - 1 + CHANNEL_BITS);
    end else if (field < MAP_COL) begin
      return MAP_SEL_W'(field + 6 + CHANNEL_BITS);
    end
    return MAP_SEL_W'(field - 19 + CHANNEL_BITS);
  endfunction

  // APB phases
  logic                  apb_ready_q;
  logic                  apb_setup;
  logic                  apb_access_next;
  logic                  apb_write;
  logic                  apb_write_next;
  logic [    WORD_W-1:0] apb_word;
  logic [APB_DATA_W-1:0] wdata;
  logic                  unused_byte_bits;

  // An access phase in the first cycle out of reset is held one cycle by
  // PREADY, so the access that completes may also follow an access phase.
  assign apb_setup        = apb_psel_i && !apb_penable_i;
  assign apb_access_next  = apb_psel_i && (!apb_penable_i || !apb_ready_q);
  assign apb_write        = apb_psel_i && apb_penable_i && apb_pwrite_i && apb_ready_q;
  assign apb_word         = apb_paddr_i[APB_ADDR_W-1:2];
  assign apb_write_next   = apb_access_next && apb_pwrite_i;
  assign wdata            = apb_pwdata_i;
  assign unused_byte_bits = ^apb_paddr_i[1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_ready_q <= 1'b0;
    end else if (!apb_ready_q) begin
      apb_ready_q <= 1'b1;
    end
  end

  assign apb_pready_o = apb_ready_q;

  // Address decode
  logic                     hit_failed_chip;
  logic                     hit_timing;
  logic                     hit_map_sel;
  logic                     hit_init_cmd;
  logic                     hit_init_wait;
  logic [SUBCH_INDEX_W-1:0] failed_chip_index;
  logic [              4:0] timing_index;
  logic [              2:0] map_sel_index;
  logic [   INIT_IDX_W-1:0] init_index;

  assign failed_chip_index = apb_word[SUBCH_INDEX_W-1:0];
  assign timing_index = apb_word[4:0];
  assign map_sel_index = apb_word[2:0];
  assign init_index = apb_word[INIT_IDX_W:1];

  assign hit_failed_chip = ((apb_word >> 2) == WORD_W'(FAILED_CHIP_BASE >> 2))
                           && (int'(apb_word[1:0]) < NUM_SUBCH);
  assign hit_timing = ((apb_word >> 5) == WORD_W'(TIMING_BASE >> 5))
                      && (int'(apb_word[4:0]) < TIMING_REGS);
  assign hit_map_sel = ((apb_word >> 3) == WORD_W'(MAP_SEL_BASE >> 3));
  assign hit_init_cmd = ((apb_word >> (INIT_IDX_W + 1)) == WORD_W'(INIT_BASE >> (INIT_IDX_W + 1)))
                        && !apb_word[0];
  assign hit_init_wait = ((apb_word >> (INIT_IDX_W + 1)) == WORD_W'(INIT_BASE >> (INIT_IDX_W + 1)))
                         && apb_word[0];

  // Write select
  // One bit per register, decoded from the address of the setup phase and
  // registered, so a write in the access phase only ands its bit with the
  // strobe. APB holds the address into the access phase.
  typedef struct packed {
    logic                    ctrl;
    logic                    init_length;
    logic                    replay_window;
    logic                    retry_limit;
    logic                    read_margin;
    logic                    debt_limit;
    logic                    watermark;
    logic                    sched_age_cap;
    logic                    scrub_ctrl;
    logic                    scrub_period;
    logic                    scrub_rows;
    logic                    threshold;
    logic                    rh_ctrl;
    logic                    rh_limit;
    logic                    rh_clear_period;
    logic                    raa_thresholds;
    logic                    raa_ref_decrement;
    logic [NUM_SUBCH-1:0]    failed_chip;
    logic [TIMING_REGS-1:0]  timing;
    logic [MAP_SEL_REGS-1:0] map_sel;
    logic [INIT_ENTRIES-1:0] init_cmd;
    logic [INIT_ENTRIES-1:0] init_wait;
  } write_sel_t;

  write_sel_t write_sel;
  write_sel_t write_sel_q;

  always_comb begin
    write_sel                   = '0;
    write_sel.ctrl              = (apb_word == CTRL_WORD);
    write_sel.init_length       = (apb_word == INIT_LENGTH_WORD);
    write_sel.replay_window     = (apb_word == REPLAY_WINDOW_WORD);
    write_sel.retry_limit       = (apb_word == RETRY_LIMIT_WORD);
    write_sel.read_margin       = (apb_word == READ_MARGIN_WORD);
    write_sel.debt_limit        = (apb_word == DEBT_LIMIT_WORD);
    write_sel.watermark         = (apb_word == WATERMARK_WORD);
    write_sel.sched_age_cap     = (apb_word == SCHED_AGE_CAP_WORD);
    write_sel.scrub_ctrl        = (apb_word == SCRUB_CTRL_WORD);
    write_sel.scrub_period      = (apb_word == SCRUB_PERIOD_WORD);
    write_sel.scrub_rows        = (apb_word == SCRUB_ROWS_WORD);
    write_sel.threshold         = (apb_word == ERROR_THRESHOLD_WORD);
    write_sel.rh_ctrl           = (apb_word == RH_CTRL_WORD);
    write_sel.rh_limit          = (apb_word == RH_LIMIT_WORD);
    write_sel.rh_clear_period   = (apb_word == RH_CLEAR_PERIOD_WORD);
    write_sel.raa_thresholds    = (apb_word == RAA_THRESHOLDS_WORD);
    write_sel.raa_ref_decrement = (apb_word == RAA_REF_DECREMENT_WORD);
    for (int sub = 0; sub < NUM_SUBCH; sub++) begin
      write_sel.failed_chip[sub] = hit_failed_chip && (int'(failed_chip_index) == sub);
    end
    for (int index = 0; index < TIMING_REGS; index++) begin
      write_sel.timing[index] = hit_timing && (int'(timing_index) == index);
    end
    for (int index = 0; index < MAP_SEL_REGS; index++) begin
      write_sel.map_sel[index] = hit_map_sel && (int'(map_sel_index) == index);
    end
    for (int entry = 0; entry < INIT_ENTRIES; entry++) begin
      write_sel.init_cmd[entry]  = hit_init_cmd && (int'(init_index) == entry);
      write_sel.init_wait[entry] = hit_init_wait && (int'(init_index) == entry);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_sel_q <= '0;
    end else if (apb_access_next) begin
      write_sel_q <= write_sel;
    end
  end

  // Register state
  logic                                  refresh_enable_q;
  logic                                  refresh_same_bank_q;
  logic                                  init_start_q;
  logic             [      INIT_IDX_W:0] init_length_q;
  logic             [               7:0] replay_window_q;
  logic             [ RETRY_LIMIT_W-1:0] retry_limit_q;
  logic             [ READ_MARGIN_W-1:0] read_margin_q;
  logic             [        DEBT_W-1:0] debt_limit_q;
  logic             [          QIDX_W:0] wr_high_q;
  logic             [          QIDX_W:0] wr_low_q;
  logic             [         AGE_W-1:0] sched_age_cap_q;
  mch_failed_chip_t [     NUM_SUBCH-1:0] failed_chip_q;
  logic             [         NCK_W-1:0] timing_q            [TIMING_NCK_REGS];
  logic             [        REFI_W-1:0] refi_q;
  logic             [     MAP_SEL_W-1:0] map_sel_q           [     MAP_FIELDS];
  mch_init_entry_t                       init_table_q        [   INIT_ENTRIES];
  logic                                  scrub_enable_q;
  logic             [SCRUB_PERIOD_W-1:0] scrub_period_q;
  logic             [         ROW_W-1:0] scrub_first_q;
  logic             [         ROW_W-1:0] scrub_last_q;
  logic             [  CHIP_COUNT_W-1:0] threshold_q;
  logic                                  rh_enable_q;
  logic                                  rh_rfm_all_bank_q;
  logic             [    RH_COUNT_W-1:0] rh_limit_q;
  logic             [    RH_CLEAR_W-1:0] rh_clear_period_q;
  logic             [         RAA_W-1:0] raa_initial_q;
  logic             [         RAA_W-1:0] raa_max_q;
  logic             [         RAA_W-1:0] raa_ref_decrement_q;

  // Control and scalar registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refresh_enable_q    <= 1'b0;
      refresh_same_bank_q <= 1'b0;
    end else if (apb_write && write_sel_q.ctrl) begin
      refresh_enable_q    <= wdata[1];
      refresh_same_bank_q <= wdata[2];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_start_q <= 1'b0;
    end else if (init_start_q || apb_write) begin
      init_start_q <= apb_write && write_sel_q.ctrl && wdata[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_length_q <= '0;
    end else if (apb_write && write_sel_q.init_length) begin
      init_length_q <= wdata[INIT_IDX_W:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_window_q <= REPLAY_WINDOW_RESET;
    end else if (apb_write && write_sel_q.replay_window) begin
      replay_window_q <= wdata[7:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_limit_q <= RETRY_LIMIT_RESET;
    end else if (apb_write && write_sel_q.retry_limit) begin
      retry_limit_q <= wdata[RETRY_LIMIT_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_margin_q <= READ_MARGIN_RESET;
    end else if (apb_write && write_sel_q.read_margin) begin
      read_margin_q <= wdata[READ_MARGIN_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      debt_limit_q <= DEBT_LIMIT_RESET;
    end else if (apb_write && write_sel_q.debt_limit) begin
      debt_limit_q <= wdata[DEBT_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_high_q <= WR_HIGH_RESET;
      wr_low_q  <= WR_LOW_RESET;
    end else if (apb_write && write_sel_q.watermark) begin
      wr_high_q <= wdata[QIDX_W:0];
      wr_low_q  <= wdata[8+:QIDX_W+1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_age_cap_q <= SCHED_AGE_CAP_RESET;
    end else if (apb_write && write_sel_q.sched_age_cap) begin
      sched_age_cap_q <= wdata[AGE_W-1:0];
    end
  end

  // Scrub and error log
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_enable_q <= 1'b0;
    end else if (apb_write && write_sel_q.scrub_ctrl) begin
      scrub_enable_q <= wdata[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_period_q <= SCRUB_PERIOD_RESET;
    end else if (apb_write && write_sel_q.scrub_period) begin
      scrub_period_q <= wdata[SCRUB_PERIOD_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_first_q <= '0;
      scrub_last_q  <= SCRUB_LAST_RESET;
    end else if (apb_write && write_sel_q.scrub_rows) begin
      scrub_first_q <= wdata[0+:ROW_W];
      scrub_last_q  <= wdata[16+:ROW_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      threshold_q <= THRESHOLD_RESET;
    end else if (apb_write && write_sel_q.threshold) begin
      threshold_q <= wdata[CHIP_COUNT_W-1:0];
    end
  end

  // Row hammer and refresh management
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rh_enable_q       <= 1'b0;
      rh_rfm_all_bank_q <= 1'b0;
    end else if (apb_write && write_sel_q.rh_ctrl) begin
      rh_enable_q       <= wdata[0];
      rh_rfm_all_bank_q <= wdata[1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rh_limit_q <= RH_LIMIT_RESET;
    end else if (apb_write && write_sel_q.rh_limit) begin
      rh_limit_q <= wdata[RH_COUNT_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rh_clear_period_q <= RH_CLEAR_PERIOD_RESET;
    end else if (apb_write && write_sel_q.rh_clear_period) begin
      rh_clear_period_q <= wdata[RH_CLEAR_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raa_initial_q <= RAA_INITIAL_RESET;
      raa_max_q     <= RAA_MAX_RESET;
    end else if (apb_write && write_sel_q.raa_thresholds) begin
      raa_initial_q <= wdata[0+:RAA_W];
      raa_max_q     <= wdata[16+:RAA_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raa_ref_decrement_q <= RAA_REF_DECREMENT_RESET;
    end else if (apb_write && write_sel_q.raa_ref_decrement) begin
      raa_ref_decrement_q <= wdata[RAA_W-1:0];
    end
  end

  // A software write in the cycle of an error-log mark wins over the mark.
  // The mark comes a cycle after its compare, so it is written only while
  // FAILED_CHIP is still clear, which keeps a second chip of the subchannel
  // from replacing the first. It sets CHIP_FAILED unless a mark of the
  // subchannel was written in the cycle before, so a mark that loses to a
  // software write still raises the interrupt, as the compare asked for.
  logic [NUM_SUBCH-1:0] mark_taken;
  logic [NUM_SUBCH-1:0] mark_taken_q;
  logic [NUM_SUBCH-1:0] chip_marked;

  for (genvar sub = 0; sub < NUM_SUBCH; sub++) begin : g_failed_chip
    logic failed_chip_write;

    assign failed_chip_write = apb_write && write_sel_q.failed_chip[sub];
    assign mark_taken[sub] = log_regs_mark_i[sub].valid && !failed_chip_q[sub].valid
                             && !failed_chip_write;
    assign chip_marked[sub] = log_regs_mark_i[sub].valid && !mark_taken_q[sub];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        failed_chip_q[sub] <= '0;
      end else if (failed_chip_write) begin
        failed_chip_q[sub] <= '{valid: wdata[CHIP_IDX_W], chip: wdata[CHIP_IDX_W-1:0]};
      end else if (mark_taken[sub]) begin
        failed_chip_q[sub] <= log_regs_mark_i[sub];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mark_taken_q[sub] <= 1'b0;
      end else if (mark_taken_q[sub] || mark_taken[sub]) begin
        mark_taken_q[sub] <= mark_taken[sub];
      end
    end
  end

  // Timing and address map
  for (genvar index = 0; index < TIMING_NCK_REGS; index++) begin : g_timing
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        timing_q[index] <= TIMING_RESET[index];
      end else if (apb_write && write_sel_q.timing[index]) begin
        timing_q[index] <= wdata[NCK_W-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refi_q <= REFI_RESET;
    end else if (apb_write && write_sel_q.timing[TIMING_NCK_REGS]) begin
      refi_q <= wdata[REFI_W-1:0];
    end
  end

  for (genvar field = 0; field < MAP_FIELDS; field++) begin : g_map_sel
    localparam int REG = field / MAP_FIELDS_PER_REG;
    localparam int LANE = field % MAP_FIELDS_PER_REG;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        map_sel_q[field] <= map_reset(field);
      end else if (apb_write && write_sel_q.map_sel[REG]) begin
        map_sel_q[field] <= wdata[8*LANE+:MAP_SEL_W];
      end
    end
  end

  // Init table
  for (genvar entry = 0; entry < INIT_ENTRIES; entry++) begin : g_init
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        init_table_q[entry].cmd     <= CMD_NOP;
        init_table_q[entry].bg      <= '0;
        init_table_q[entry].bank    <= '0;
        init_table_q[entry].mr_addr <= '0;
        init_table_q[entry].mr_op   <= '0;
      end else if (apb_write && write_sel_q.init_cmd[entry]) begin
        init_table_q[entry].cmd     <= mch_cmd_e'(wdata[3:0]);
        init_table_q[entry].bg      <= wdata[4+:BG_W];
        init_table_q[entry].bank    <= wdata[8+:BANK_W];
        init_table_q[entry].mr_addr <= wdata[16+:MR_W];
        init_table_q[entry].mr_op   <= wdata[24+:MR_W];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        init_table_q[entry].wait_cycles <= '0;
      end else if (apb_write && write_sel_q.init_wait[entry]) begin
        init_table_q[entry].wait_cycles <= wdata[WAIT_W-1:0];
      end
    end
  end

  // Init table read
  // The entry leaves a flop a cycle after its index, so that no path runs
  // from the index input to the entry output. The player asks for each entry
  // one cycle ahead to keep its WAIT + 1 spacing.
  mch_init_entry_t [NUM_SUBCH-1:0] init_entry_q;

  for (genvar sub = 0; sub < NUM_SUBCH; sub++) begin : g_init_read
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        init_entry_q[sub] <= '0;
      end else begin
        init_entry_q[sub] <= init_table_q[sub_regs_init_index_i[sub]];
      end
    end
  end

  assign regs_sub_init_entry_o = init_entry_q;

  // Status
  logic                 ingress_empty;
  logic [NUM_SUBCH-1:0] sub_idle;
  logic                 scrub_enable_seen_q;
  logic [NUM_SUBCH-1:0] scrub_stopping;

  assign ingress_empty = (ingress_regs_pending_i == '0);

  // The subchannels take SCRUB_CTRL a cycle late and can still place a scrub
  // in the cycle after ENABLE is cleared. SCRUB_BUSY reads set in that cycle
  // where the scrubber still runs, so that software waiting for it to clear
  // cannot miss that scrub.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_enable_seen_q <= 1'b0;
    end else if (scrub_enable_seen_q != scrub_enable_q) begin
      scrub_enable_seen_q <= scrub_enable_q;
    end
  end

  for (genvar sub = 0; sub < NUM_SUBCH; sub++) begin : g_scrub_stopping
    assign scrub_stopping[sub] = scrub_enable_seen_q && !scrub_enable_q
                                 && sub_regs_status_i[sub].init_done && !sub_regs_failed_i[sub];
  end

  for (genvar sub = 0; sub < NUM_SUBCH; sub++) begin : g_idle
    assign sub_idle[sub] = sub_regs_status_i[sub].idle;
  end

  // Interrupt, status counters and error log
  logic [APB_DATA_W-1:0] status_scalar_value;
  logic                  status_scalar_hit;
  logic [APB_DATA_W-1:0] status_errors_value;
  logic                  status_errors_hit;

  mch_regs_status #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_status (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .apb_word_i             (apb_word),
      .apb_access_next_i      (apb_access_next),
      .apb_write_i            (apb_write),
      .apb_write_next_i       (apb_write_next),
      .apb_wdata_i            (wdata[IRQ_SOURCES-1:0]),
      .status_scalar_value_o  (status_scalar_value),
      .status_scalar_hit_o    (status_scalar_hit),
      .status_errors_value_o  (status_errors_value),
      .status_errors_hit_o    (status_errors_hit),
      .status_cpu_irq_o       (regs_cpu_irq_o),
      .sub_regs_status_i      (sub_regs_status_i),
      .sub_regs_failed_i      (sub_regs_failed_i),
      .sub_regs_alert_i       (sub_regs_alert_i),
      .log_regs_chip_errors_i (log_regs_chip_errors_i),
      .chip_marked_i          (chip_marked),
      .log_regs_overflow_i    (log_regs_overflow_i),
      .log_regs_record_valid_i(log_regs_record_valid_i),
      .log_regs_record_i      (log_regs_record_i),
      .log_regs_record_line_i (log_regs_record_line_i),
      .log_regs_record_count_i(log_regs_record_count_i),
      .log_regs_lost_i        (log_regs_lost_i),
      .log_regs_record_added_i(log_regs_record_added_i),
      .regs_log_pop_o         (regs_log_pop_o),
      .regs_log_count_clear_o (regs_log_count_clear_o)
  );

  // Host and pool registers
  logic [APB_DATA_W-1:0] host_scalar_value;
  logic                  host_scalar_hit;
  logic [APB_DATA_W-1:0] host_table_value;
  logic                  host_table_hit;
  logic [APB_DATA_W-1:0] host_pool_value;

  mch_regs_host #(
      .NUM_HOSTS   (NUM_HOSTS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_host (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .apb_word_i            (apb_word),
      .apb_access_next_i     (apb_access_next),
      .apb_write_i           (apb_write),
      .apb_wdata_i           (wdata),
      .host_scalar_value_o   (host_scalar_value),
      .host_scalar_hit_o     (host_scalar_hit),
      .host_table_value_o    (host_table_value),
      .host_table_hit_o      (host_table_hit),
      .host_pool_value_o     (host_pool_value),
      .regs_pool_o           (regs_pool_o),
      .regs_ingress_o        (regs_ingress_o),
      .regs_arb_o            (regs_arb_o),
      .ingress_regs_pending_i(ingress_regs_pending_i)
  );

  // Read views padded to the full index range, so that no read can index
  // past the end of an array
  logic [TIMING_SLOTS-1:0][            REFI_W-1:0]                timing_read;
  logic [MAP_SEL_REGS-1:0][MAP_FIELDS_PER_REG-1:0][MAP_SEL_W-1:0] map_sel_read;

  always_comb begin
    timing_read = '0;
    for (int index = 0; index < TIMING_NCK_REGS; index++) begin
      timing_read[index] = REFI_W'(timing_q[index]);
    end
    timing_read[TIMING_NCK_REGS] = refi_q;

    map_sel_read = '0;
    for (int field = 0; field < MAP_FIELDS; field++) begin
      map_sel_read[field/MAP_FIELDS_PER_REG][field%MAP_FIELDS_PER_REG] = map_sel_q[field];
    end
  end

  // Read blocks
  // The upper address bits only pick a block and never reach the word muxes,
  // because their fanout through the full mux missed the input budget.
  localparam int OFFSET_W = 6;
  localparam int BLOCK_W = WORD_W - OFFSET_W;
  localparam int READ_BLOCKS = 7;
  localparam int SCALAR_READ = 0;
  localparam int TIMING_READ = 1;
  localparam int MAP_SEL_READ = 2;
  localparam int HOST_TABLE_READ = 3;
  localparam int CHIP_ERRORS_READ = 4;
  localparam int POOL_READ = 5;
  localparam int INIT_READ = 6;
  localparam logic [BLOCK_W-1:0] SCALAR_BLOCK = '0;
  localparam logic [BLOCK_W-1:0] TIMING_BLOCK = BLOCK_W'(TIMING_BASE >> OFFSET_W);
  localparam logic [BLOCK_W-1:0] MAP_SEL_BLOCK = BLOCK_W'(MAP_SEL_BASE >> OFFSET_W);
  localparam logic [BLOCK_W-1:0] HOST_TABLE_BLOCK = BLOCK_W'(('h300 >> 2) >> OFFSET_W);
  localparam logic [BLOCK_W-1:0] CHIP_ERRORS_BLOCK = BLOCK_W'(('h400 >> 2) >> OFFSET_W);
  localparam logic [BLOCK_W-1:0] POOL_BLOCK = BLOCK_W'(('h800 >> 2) >> OFFSET_W);
  localparam logic [BLOCK_W-1:0] INIT_BLOCK = BLOCK_W'(INIT_BASE >> OFFSET_W);

  logic [OFFSET_W-1:0] read_offset;
  logic [ BLOCK_W-1:0] read_block;

  assign read_offset = apb_word[OFFSET_W-1:0];
  assign read_block  = apb_word[WORD_W-1:OFFSET_W];

  // Scalar block, shared with both submodules
  logic [APB_DATA_W-1:0] scalar_value;
  logic                  scalar_hit;

  always_comb begin
    scalar_value = '0;
    scalar_hit   = 1'b1;
    unique case (1'b1)
      read_offset == OFFSET_W'(ID_WORD): scalar_value = ID_VALUE;
      read_offset == OFFSET_W'(CTRL_WORD): scalar_value[2:1] = {refresh_same_bank_q, refresh_enable_q};
      read_offset == OFFSET_W'(STATUS_WORD): begin
        for (int sub = 0; sub < NUM_SUBCH; sub++) begin
          scalar_value[sub]    = sub_regs_status_i[sub].init_done;
          scalar_value[12+sub] = sub_regs_status_i[sub].phy_error;
          scalar_value[16+sub] = sub_regs_failed_i[sub];
          scalar_value[20+sub] = sub_regs_status_i[sub].scrub_busy || scrub_stopping[sub];
        end
        scalar_value[8] = (&sub_idle) && ingress_empty;
      end
      read_offset == OFFSET_W'(INIT_LENGTH_WORD): scalar_value[INIT_IDX_W:0] = init_length_q;
      read_offset == OFFSET_W'(REPLAY_WINDOW_WORD): scalar_value[7:0] = replay_window_q;
      read_offset == OFFSET_W'(RETRY_LIMIT_WORD): scalar_value[RETRY_LIMIT_W-1:0] = retry_limit_q;
      read_offset == OFFSET_W'(READ_MARGIN_WORD): scalar_value[READ_MARGIN_W-1:0] = read_margin_q;
      read_offset == OFFSET_W'(DEBT_LIMIT_WORD): scalar_value[DEBT_W-1:0] = debt_limit_q;
      read_offset == OFFSET_W'(WATERMARK_WORD): begin
        scalar_value[QIDX_W:0]    = wr_high_q;
        scalar_value[8+:QIDX_W+1] = wr_low_q;
      end
      read_offset == OFFSET_W'(SCHED_AGE_CAP_WORD): scalar_value[AGE_W-1:0] = sched_age_cap_q;
      read_offset == OFFSET_W'(REFRESH_DEBT_WORD): begin
        for (int sub = 0; sub < NUM_SUBCH; sub++) begin
          scalar_value[DEBT_W*sub+:DEBT_W] = sub_regs_status_i[sub].refresh_debt;
        end
      end
      read_offset == OFFSET_W'(ERROR_THRESHOLD_WORD): scalar_value[CHIP_COUNT_W-1:0] = threshold_q;
      read_offset == OFFSET_W'(SCRUB_CTRL_WORD): scalar_value[0] = scrub_enable_q;
      read_offset == OFFSET_W'(SCRUB_PERIOD_WORD): scalar_value[SCRUB_PERIOD_W-1:0] = scrub_period_q;
      read_offset == OFFSET_W'(SCRUB_ROWS_WORD): begin
        scalar_value[0+:ROW_W]  = scrub_first_q;
        scalar_value[16+:ROW_W] = scrub_last_q;
      end
      read_offset == OFFSET_W'(RH_CTRL_WORD): scalar_value[1:0] = {rh_rfm_all_bank_q, rh_enable_q};
      read_offset == OFFSET_W'(RH_LIMIT_WORD): scalar_value[RH_COUNT_W-1:0] = rh_limit_q;
      read_offset == OFFSET_W'(RH_CLEAR_PERIOD_WORD): scalar_value[RH_CLEAR_W-1:0] = rh_clear_period_q;
      read_offset == OFFSET_W'(RAA_THRESHOLDS_WORD): begin
        scalar_value[0+:RAA_W]  = raa_initial_q;
        scalar_value[16+:RAA_W] = raa_max_q;
      end
      read_offset == OFFSET_W'(RAA_REF_DECREMENT_WORD): scalar_value[RAA_W-1:0] = raa_ref_decrement_q;
      (read_offset >> 2) == OFFSET_W'(FAILED_CHIP_BASE >> 2)
      && int'(read_offset[1:0]) < NUM_SUBCH: begin
        scalar_value[CHIP_IDX_W-1:0] = failed_chip_q[failed_chip_index].chip;
        scalar_value[CHIP_IDX_W]     = failed_chip_q[failed_chip_index].valid;
      end
      default: scalar_hit = 1'b0;
    endcase
  end

  // Block words
  logic [READ_BLOCKS-1:0][APB_DATA_W-1:0] read_word;
  logic [READ_BLOCKS-1:0]                 read_hit;

  always_comb begin
    read_word = '0;

    read_word[SCALAR_READ] = scalar_value | status_scalar_value | host_scalar_value;

    read_word[TIMING_READ][REFI_W-1:0] = timing_read[timing_index];

    for (int lane = 0; lane < MAP_FIELDS_PER_REG; lane++) begin
      read_word[MAP_SEL_READ][8*lane+:MAP_SEL_W] = map_sel_read[map_sel_index][lane];
    end

    read_word[HOST_TABLE_READ]  = host_table_value;
    read_word[CHIP_ERRORS_READ] = status_errors_value;
    read_word[POOL_READ]        = host_pool_value;

    if (read_offset[0]) begin
      read_word[INIT_READ][WAIT_W-1:0] = init_table_q[init_index].wait_cycles;
    end else begin
      read_word[INIT_READ][3:0]       = init_table_q[init_index].cmd;
      read_word[INIT_READ][4+:BG_W]   = init_table_q[init_index].bg;
      read_word[INIT_READ][8+:BANK_W] = init_table_q[init_index].bank;
      read_word[INIT_READ][16+:MR_W]  = init_table_q[init_index].mr_addr;
      read_word[INIT_READ][24+:MR_W]  = init_table_q[init_index].mr_op;
    end
  end

  // Block selects
  always_comb begin
    read_hit                   = '0;
    read_hit[SCALAR_READ]      = (read_block == SCALAR_BLOCK)
                                 && (scalar_hit || status_scalar_hit || host_scalar_hit);
    read_hit[TIMING_READ]      = (read_block == TIMING_BLOCK) && !read_offset[5]
                                 && (int'(read_offset[4:0]) < TIMING_REGS);
    read_hit[MAP_SEL_READ]     = (read_block == MAP_SEL_BLOCK) && (read_offset[5:3] == '0);
    read_hit[HOST_TABLE_READ]  = (read_block == HOST_TABLE_BLOCK) && host_table_hit;
    read_hit[CHIP_ERRORS_READ] = (read_block == CHIP_ERRORS_BLOCK) && status_errors_hit;
    read_hit[POOL_READ]        = (read_block == POOL_BLOCK);
    read_hit[INIT_READ]        = (read_block == INIT_BLOCK);
  end

  // Setup phase registers
  logic [READ_BLOCKS-1:0][APB_DATA_W-1:0] read_word_q;
  logic [READ_BLOCKS-1:0]                 read_sel_q;
  logic                                   pslverr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_word_q <= '0;
    end else if (apb_setup) begin
      read_word_q <= read_word;
    end
  end

  // Writes read 0. The select has no reset, so that synthesis may take a
  // flop strong enough to drive the read data port. It is cleared in the
  // first cycle out of reset instead, for an access phase that no setup
  // phase went before.
  always_ff @(posedge clk) begin
    if (apb_setup || !apb_ready_q) begin
      read_sel_q <= (apb_setup && !apb_pwrite_i) ? read_hit : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pslverr_q <= 1'b0;
    end else if (apb_setup || pslverr_q) begin
      pslverr_q <= apb_setup && (read_hit == '0);
    end
  end

  // Access phase select
  logic [APB_DATA_W-1:0] read_data;

  always_comb begin
    read_data = '0;
    for (int block = 0; block < READ_BLOCKS; block++) begin
      read_data = read_data | (read_word_q[block] & {APB_DATA_W{read_sel_q[block]}});
    end
  end

  assign apb_prdata_o  = read_data;
  assign apb_pslverr_o = pslverr_q;

  // Configuration out
  assign regs_timing_o = timing_cfg(timing_q, refi_q);

  always_comb begin
    for (int field = 0; field < MAP_FIELDS; field++) begin
      regs_map_o.sel[field] = map_sel_q[field];
    end
  end

  // The error log rebuilds its inverse map after every MAP_SEL write
  logic map_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_write_q <= 1'b0;
    end else if (map_write_q || apb_write_next) begin
      map_write_q <= apb_write_next && hit_map_sel;
    end
  end

  assign regs_map_write_o = map_write_q;

  // Timing write flag, high in the access phase of a write to a timing
  // register that sets a distance, which leaves out T_CL and T_REFI. The
  // subchannels must know of the write in that cycle, one cycle before its
  // value reaches them.
  localparam logic [4:0] T_CL_INDEX = 5'd0;
  localparam logic [4:0] T_REFI_INDEX = 5'(TIMING_NCK_REGS);

  logic hit_distance;
  logic retime_q;

  assign hit_distance = hit_timing && (timing_index != T_CL_INDEX)
                        && (timing_index != T_REFI_INDEX);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retime_q <= 1'b0;
    end else if (retime_q || apb_write_next) begin
      retime_q <= apb_write_next && hit_distance;
    end
  end

  assign regs_sub_retime_o = retime_q;

  assign regs_sched_o = '{wr_high: wr_high_q, wr_low: wr_low_q, age_cap: sched_age_cap_q};

  // A debt limit of zero or above the maximum is delivered as the maximum
  assign regs_refresh_o = '{
          enable: refresh_enable_q,
          same_bank: refresh_same_bank_q,
          debt_limit:
          (
          debt_limit_q == '0 || debt_limit_q > DEBT_LIMIT_RESET
          ) ?
          DEBT_LIMIT_RESET
          :
          debt_limit_q
      };

  // A scrub period of zero is delivered as one
  assign regs_scrub_o = '{
          enable: scrub_enable_q,
          period: (scrub_period_q == '0) ? SCRUB_PERIOD_W'(1) : scrub_period_q,
          row_first: scrub_first_q,
          row_last: scrub_last_q
      };

  assign regs_log_cfg_o = '{threshold: threshold_q};

  assign regs_rh_o = '{
          enable: rh_enable_q,
          rfm_all_bank: rh_rfm_all_bank_q,
          limit: rh_limit_q,
          clear_period: rh_clear_period_q
      };

  assign regs_raa_o = '{
          initial_threshold: raa_initial_q,
          max_threshold: raa_max_q,
          ref_decrement: raa_ref_decrement_q
      };

  assign regs_replay_window_o = replay_window_q;
  assign regs_retry_limit_o = (retry_limit_q == '0) ? RETRY_LIMIT_W'(1) : retry_limit_q;
  assign regs_read_margin_o = read_margin_q;
  assign regs_failed_chip_o = failed_chip_q;
  assign regs_init_start_o = init_start_q;
  assign regs_init_length_o = init_length_q;

endmodule
