// Interrupt, status counters and error-log registers of the register file.
// It decodes its own offsets from the APB word address, registers the write
// decode in the setup phase and takes writes in the access phase like the rest
// of the file. Its read data goes to mch_regs as one word for each block of 64
// words it has registers in, muxed by the low six address bits alone.
module mch_regs_status
  import mch_pkg::*;
#(
    parameter  int NUM_CHANNELS = 2,
    localparam int NUM_SUBCH    = NUM_CHANNELS * SUBCH_PER_CHANNEL,
    localparam int WORD_W       = APB_ADDR_W - 2
) (
    input logic clk,
    input logic rst_n,

    // Register access from mch_regs
    input  logic [     WORD_W-1:0] apb_word_i,
    input  logic                   apb_access_next_i,
    input  logic                   apb_write_i,
    input  logic                   apb_write_next_i,
    input  logic [IRQ_SOURCES-1:0] apb_wdata_i,
    output logic [ APB_DATA_W-1:0] status_scalar_value_o,
    output logic                   status_scalar_hit_o,
    output logic [ APB_DATA_W-1:0] status_errors_value_o,
    output logic                   status_errors_hit_o,
    output logic                   status_cpu_irq_o,

    // Subchannel pulses
    input mch_sub_status_t [NUM_SUBCH-1:0] sub_regs_status_i,
    input logic            [NUM_SUBCH-1:0] sub_regs_failed_i,
    input logic            [NUM_SUBCH-1:0] sub_regs_alert_i,

    // Error log
    input logic [NUM_SUBCH-1:0][NUM_CHIPS-1:0][CHIP_COUNT_W-1:0] log_regs_chip_errors_i,
    input logic [NUM_SUBCH-1:0] chip_marked_i,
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

  localparam int MAX_SUBCH = 2 * SUBCH_PER_CHANNEL;
  localparam int LOST_TICKS_W = 8;
  localparam int RH_EVENTS_W = 8;
  localparam int SCRUB_COUNT_W = 32;
  localparam int CHIP_SLOTS = 16;
  localparam int LINE_HIGH_W = ADDR_W - APB_DATA_W;

  // Word offsets (byte offset / 4)
  localparam logic [WORD_W-1:0] IRQ_STATUS_WORD = WORD_W'('h00C >> 2);
  localparam logic [WORD_W-1:0] IRQ_ENABLE_WORD = WORD_W'('h010 >> 2);
  localparam logic [WORD_W-1:0] REFRESH_LOST_WORD = WORD_W'('h030 >> 2);
  localparam logic [WORD_W-1:0] RECORD_STATUS_WORD = WORD_W'('h060 >> 2);
  localparam logic [WORD_W-1:0] RECORD_INFO_WORD = WORD_W'('h064 >> 2);
  localparam logic [WORD_W-1:0] RECORD_ADDR_WORD = WORD_W'('h068 >> 2);
  localparam logic [WORD_W-1:0] RECORD_SYNDROME_WORD = WORD_W'('h06C >> 2);
  localparam logic [WORD_W-1:0] RECORD_POP_WORD = WORD_W'('h070 >> 2);
  localparam logic [WORD_W-1:0] EVENT_OVERFLOW_WORD = WORD_W'('h074 >> 2);
  localparam logic [WORD_W-1:0] RECORD_LINE_LO_WORD = WORD_W'('h07C >> 2);
  localparam logic [WORD_W-1:0] RECORD_LINE_HI_WORD = WORD_W'('h0A0 >> 2);
  localparam logic [WORD_W-1:0] RH_EVENTS_WORD = WORD_W'('h0E4 >> 2);
  localparam logic [WORD_W-1:0] ALERT_COUNT_WORD = WORD_W'('h0C4 >> 2);
  localparam int SCRUB_COUNT_BASE = 'h090 >> 2;
  localparam int CHIP_ERRORS_BASE = 'h400 >> 2;

  // Address decode
  logic       hit_chip_errors;
  logic [1:0] scrub_count_index;
  logic [1:0] chip_errors_sub;
  logic [3:0] chip_errors_chip;
  logic       irq_status_sel_q;
  logic       irq_enable_sel_q;
  logic       write_irq_status;
  logic       write_irq_enable;

  assign scrub_count_index = apb_word_i[1:0];
  assign chip_errors_sub = apb_word_i[5:4];
  assign chip_errors_chip = apb_word_i[3:0];

  assign hit_chip_errors = ((apb_word_i >> 6) == WORD_W'(CHIP_ERRORS_BASE >> 6))
                           && (int'(chip_errors_sub) < NUM_SUBCH)
                           && (int'(chip_errors_chip) < NUM_CHIPS);

  // Write select, registered in the setup phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_sel_q <= 1'b0;
      irq_enable_sel_q <= 1'b0;
    end else if (apb_access_next_i) begin
      irq_status_sel_q <= (apb_word_i == IRQ_STATUS_WORD);
      irq_enable_sel_q <= (apb_word_i == IRQ_ENABLE_WORD);
    end
  end

  assign write_irq_status = apb_write_i && irq_status_sel_q;
  assign write_irq_enable = apb_write_i && irq_enable_sel_q;

  // Interrupt sources. A subchannel's PHY error is a level, so it sets the
  // status on its rising edge and software can clear the bit under it.
  logic [  NUM_SUBCH-1:0] phy_error;
  logic [  NUM_SUBCH-1:0] phy_error_seen_q;
  logic [  NUM_SUBCH-1:0] refresh_lost;
  logic [  NUM_SUBCH-1:0] scrub_done;
  logic [  NUM_SUBCH-1:0] rh_hot;
  logic [  NUM_SUBCH-1:0] failed_seen_q;
  logic [IRQ_SOURCES-1:0] irq_event;
  logic [IRQ_SOURCES-1:0] irq_clear;
  logic [IRQ_SOURCES-1:0] irq_status_q;
  logic [IRQ_SOURCES-1:0] irq_enable_q;

  for (genvar sub = 0; sub < NUM_SUBCH; sub++) begin : g_sources
    assign phy_error[sub]    = sub_regs_status_i[sub].phy_error;
    assign refresh_lost[sub] = sub_regs_status_i[sub].refresh_lost;
    assign scrub_done[sub]   = sub_regs_status_i[sub].scrub_done;
    assign rh_hot[sub]       = sub_regs_status_i[sub].rh_hot;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_error_seen_q <= '0;
    end else if (phy_error != phy_error_seen_q) begin
      phy_error_seen_q <= phy_error;
    end
  end

  // The failed flag is sticky, so its rising edge is the event
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_seen_q <= '0;
    end else if (sub_regs_failed_i != failed_seen_q) begin
      failed_seen_q <= sub_regs_failed_i;
    end
  end

  always_comb begin
    irq_event                   = '0;
    irq_event[IRQ_PHY_ERROR]    = |(phy_error & ~phy_error_seen_q);
    irq_event[IRQ_RECORD]       = log_regs_record_added_i;
    irq_event[IRQ_CHIP_FAILED]  = |chip_marked_i;
    irq_event[IRQ_REFRESH_LOST] = |refresh_lost;
    irq_event[IRQ_ROW_HAMMER]   = |rh_hot;
    irq_event[IRQ_SUBCH_FAILED] = |(sub_regs_failed_i & ~failed_seen_q);
  end

  // Write one to clear. An event in the cycle of the clear wins.
  assign irq_clear = write_irq_status ? apb_wdata_i : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if ((irq_event | irq_clear) != '0) begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_event;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (write_irq_enable) begin
      irq_enable_q <= apb_wdata_i;
    end
  end

  assign status_cpu_irq_o = |(irq_status_q & irq_enable_q);

  // Status counters
  logic [NUM_SUBCH-1:0][ LOST_TICKS_W-1:0] lost_ticks_q;
  logic [NUM_SUBCH-1:0][SCRUB_COUNT_W-1:0] scrub_count_q;
  logic [NUM_SUBCH-1:0][  RH_EVENTS_W-1:0] rh_events_q;

  for (genvar sub = 0; sub < NUM_SUBCH; sub++) begin : g_counters
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lost_ticks_q[sub] <= '0;
      end else if (refresh_lost[sub] && (lost_ticks_q[sub] != '1)) begin
        lost_ticks_q[sub] <= lost_ticks_q[sub] + LOST_TICKS_W'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        scrub_count_q[sub] <= '0;
      end else if (scrub_done[sub]) begin
        scrub_count_q[sub] <= scrub_count_q[sub] + SCRUB_COUNT_W'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rh_events_q[sub] <= '0;
      end else if (rh_hot[sub] && (rh_events_q[sub] != '1)) begin
        rh_events_q[sub] <= rh_events_q[sub] + RH_EVENTS_W'(1);
      end
    end
  end

  // Alerts per subchannel, saturating
  logic [NUM_SUBCH-1:0][ALERT_COUNT_W-1:0] alert_count_q;

  for (genvar sub = 0; sub < NUM_SUBCH; sub++) begin : g_alert_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        alert_count_q[sub] <= '0;
      end else if (sub_regs_alert_i[sub] && (alert_count_q[sub] != '1)) begin
        alert_count_q[sub] <= alert_count_q[sub] + ALERT_COUNT_W'(1);
      end
    end
  end

  // Error log requests
  // Both are decoded from the setup phase and registered, so they are high in
  // the access phase as a write there would be, without a path from the APB
  // inputs to the unit's outputs.
  logic                                pop_q;
  logic [NUM_SUBCH-1:0][NUM_CHIPS-1:0] count_clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_q <= 1'b0;
    end else if (pop_q || apb_write_next_i) begin
      pop_q <= apb_write_next_i && (apb_word_i == RECORD_POP_WORD) && apb_wdata_i[0];
    end
  end

  assign regs_log_pop_o = pop_q;

  for (genvar sub = 0; sub < NUM_SUBCH; sub++) begin : g_clear_sub
    for (genvar chip = 0; chip < NUM_CHIPS; chip++) begin : g_clear_chip
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_clear_q[sub][chip] <= 1'b0;
        end else if (count_clear_q[sub][chip] || apb_write_next_i) begin
          count_clear_q[sub][chip] <= apb_write_next_i && hit_chip_errors
                                      && (int'(chip_errors_sub) == sub)
                                      && (int'(chip_errors_chip) == chip);
        end
      end
    end
  end

  assign regs_log_count_clear_o = count_clear_q;

  // Read views padded to the largest build, so that no read index can run
  // past the end of an array
  logic        [MAX_SUBCH-1:0][ LOST_TICKS_W-1:0]                   lost_ticks;
  logic        [MAX_SUBCH-1:0][SCRUB_COUNT_W-1:0]                   scrub_count;
  logic        [MAX_SUBCH-1:0][   CHIP_SLOTS-1:0][CHIP_COUNT_W-1:0] chip_errors;
  logic        [MAX_SUBCH-1:0][   OVERFLOW_W-1:0]                   overflow;
  logic        [MAX_SUBCH-1:0][  RH_EVENTS_W-1:0]                   rh_events;
  logic        [MAX_SUBCH-1:0][ALERT_COUNT_W-1:0]                   alert_count;
  mch_record_t                                                      record;
  logic        [   ADDR_W-1:0]                                      record_line;

  always_comb begin
    lost_ticks  = '0;
    scrub_count = '0;
    chip_errors = '0;
    overflow    = '0;
    rh_events   = '0;
    alert_count = '0;
    for (int sub = 0; sub < NUM_SUBCH; sub++) begin
      lost_ticks[sub]  = lost_ticks_q[sub];
      scrub_count[sub] = scrub_count_q[sub];
      for (int chip = 0; chip < NUM_CHIPS; chip++) begin
        chip_errors[sub][chip] = log_regs_chip_errors_i[sub][chip];
      end
      overflow[sub] = log_regs_overflow_i[sub];
      rh_events[sub] = rh_events_q[sub];
      overflow[sub] = log_regs_overflow_i[sub];
      alert_count[sub] = alert_count_q[sub];
    end
  end

  assign record      = log_regs_record_valid_i ? log_regs_record_i : '0;
  assign record_line = log_regs_record_valid_i ? log_regs_record_line_i : '0;

  // Read words
  // Decoded from the offset within the block only. mch_regs checks the
  // block number beside these and applies it after the setup phase register.
  localparam int OFFSET_W = 6;

  logic [OFFSET_W-1:0] read_offset;

  assign read_offset = apb_word_i[OFFSET_W-1:0];

  always_comb begin
    status_scalar_value_o = '0;
    status_scalar_hit_o   = 1'b1;
    unique case (1'b1)
      read_offset == OFFSET_W'(IRQ_STATUS_WORD): status_scalar_value_o[IRQ_SOURCES-1:0] = irq_status_q;
      read_offset == OFFSET_W'(IRQ_ENABLE_WORD): status_scalar_value_o[IRQ_SOURCES-1:0] = irq_enable_q;
      read_offset == OFFSET_W'(REFRESH_LOST_WORD): status_scalar_value_o = lost_ticks;
      read_offset == OFFSET_W'(RECORD_STATUS_WORD): begin
        status_scalar_value_o[RECORD_COUNT_W-1:0] = log_regs_record_count_i;
        status_scalar_value_o[16+:LOST_COUNT_W]   = log_regs_lost_i;
      end
      read_offset == OFFSET_W'(RECORD_INFO_WORD): begin
        status_scalar_value_o[2:0]            = record.kind;
        status_scalar_value_o[5:4]            = record.src;
        status_scalar_value_o[8+:SUBCH_IDX_W] = record.subch;
        status_scalar_value_o[12+:CHIP_IDX_W] = record.chip;
        status_scalar_value_o[16+:HOST_W]     = record.host;
        status_scalar_value_o[26:24]          = record.syndrome.codeword;
        status_scalar_value_o[31]             = log_regs_record_valid_i;
      end
      read_offset == OFFSET_W'(RECORD_ADDR_WORD): begin
        status_scalar_value_o[0+:COL_W]   = record.dram.col;
        status_scalar_value_o[7+:ROW_W]   = record.dram.row;
        status_scalar_value_o[23+:BANK_W] = record.dram.bank;
        status_scalar_value_o[25+:BG_W]   = record.dram.bg;
      end
      read_offset == OFFSET_W'(RECORD_SYNDROME_WORD): begin
        status_scalar_value_o[0+:SYM_W] = record.syndrome.s0;
        status_scalar_value_o[8+:SYM_W] = record.syndrome.s1;
      end
      read_offset == OFFSET_W'(RECORD_LINE_LO_WORD): status_scalar_value_o = record_line[APB_DATA_W-1:0];
      read_offset == OFFSET_W'(RECORD_LINE_HI_WORD): begin
        status_scalar_value_o[LINE_HIGH_W-1:0] = record_line[ADDR_W-1:APB_DATA_W];
      end
      read_offset == OFFSET_W'(RECORD_POP_WORD): status_scalar_value_o = '0;
      read_offset == OFFSET_W'(EVENT_OVERFLOW_WORD): status_scalar_value_o = overflow;
      read_offset == OFFSET_W'(RH_EVENTS_WORD): status_scalar_value_o = rh_events;
      read_offset == OFFSET_W'(ALERT_COUNT_WORD): status_scalar_value_o = alert_count;
      (read_offset >> 2) == OFFSET_W'(SCRUB_COUNT_BASE >> 2)
      && int'(scrub_count_index) < NUM_SUBCH: begin
        status_scalar_value_o = scrub_count[scrub_count_index];
      end
      default: status_scalar_hit_o = 1'b0;
    endcase
  end

  always_comb begin
    status_errors_value_o = '0;
    status_errors_hit_o   = (int'(chip_errors_sub) < NUM_SUBCH)
                            && (int'(chip_errors_chip) < NUM_CHIPS);
    status_errors_value_o[CHIP_COUNT_W-1:0] = chip_errors[chip_errors_sub][chip_errors_chip];
  end

endmodule
