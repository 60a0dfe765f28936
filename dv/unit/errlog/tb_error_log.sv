// Error log unit testbench top with flat ports for cocotb
module tb_error_log
  import mch_pkg::*;
#(
    parameter  int NUM_CHANNELS = 2,
    localparam int NUM_SUBCH    = NUM_CHANNELS * SUBCH_PER_CHANNEL
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_SUBCH-1:0][$bits(mch_event_t)-1:0] sub_log_event_i,
    input logic [NUM_SUBCH-1:0][$bits(mch_event_t)-1:0] sub_log_replay_event_i,
    input logic [NUM_SUBCH-1:0][$bits(mch_event_t)-1:0] sub_log_rh_event_i,
    input logic [$bits(mch_errlog_cfg_t)-1:0] regs_log_cfg_i,
    input logic [$bits(mch_map_cfg_t)-1:0] regs_log_map_i,
    input logic regs_log_map_write_i,
    input logic [NUM_SUBCH-1:0][$bits(mch_failed_chip_t)-1:0] regs_log_failed_chip_i,
    input logic [NUM_SUBCH-1:0][NUM_CHIPS-1:0] regs_log_count_clear_i,
    input logic regs_log_pop_i,
    output logic [NUM_SUBCH-1:0][NUM_CHIPS-1:0][CHIP_COUNT_W-1:0] log_regs_chip_errors_o,
    output logic [NUM_SUBCH-1:0][$bits(mch_failed_chip_t)-1:0] log_regs_mark_o,
    output logic [NUM_SUBCH-1:0][OVERFLOW_W-1:0] log_regs_overflow_o,
    output logic log_regs_record_valid_o,
    output logic [$bits(mch_record_t)-1:0] log_regs_record_o,
    output logic [ADDR_W-1:0] log_regs_record_line_o,
    output logic [RECORD_COUNT_W-1:0] log_regs_record_count_o,
    output logic [LOST_COUNT_W-1:0] log_regs_lost_o,
    output logic log_regs_record_added_o
);

  mch_event_t       [NUM_SUBCH-1:0] read_event;
  mch_event_t       [NUM_SUBCH-1:0] replay_event;
  mch_event_t       [NUM_SUBCH-1:0] rh_event;
  mch_failed_chip_t [NUM_SUBCH-1:0] failed_chip;
  mch_failed_chip_t [NUM_SUBCH-1:0] mark;
  mch_record_t                      record;

  assign read_event = sub_log_event_i;
  assign replay_event = sub_log_replay_event_i;
  assign rh_event = sub_log_rh_event_i;
  assign failed_chip = regs_log_failed_chip_i;
  assign log_regs_mark_o = mark;
  assign log_regs_record_o = record;

  mch_error_log #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_error_log (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sub_log_event_i        (read_event),
      .sub_log_replay_event_i (replay_event),
      .sub_log_rh_event_i     (rh_event),
      .regs_log_cfg_i         (regs_log_cfg_i),
      .regs_log_map_i         (regs_log_map_i),
      .regs_log_map_write_i   (regs_log_map_write_i),
      .regs_log_failed_chip_i (failed_chip),
      .regs_log_count_clear_i (regs_log_count_clear_i),
      .regs_log_pop_i         (regs_log_pop_i),
      .log_regs_chip_errors_o (log_regs_chip_errors_o),
      .log_regs_mark_o        (mark),
      .log_regs_overflow_o    (log_regs_overflow_o),
      .log_regs_record_valid_o(log_regs_record_valid_o),
      .log_regs_record_o      (record),
      .log_regs_record_line_o (log_regs_record_line_o),
      .log_regs_record_count_o(log_regs_record_count_o),
      .log_regs_lost_o        (log_regs_lost_o),
      .log_regs_record_added_o(log_regs_record_added_o)
  );

endmodule
