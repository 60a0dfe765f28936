// Machala-MC top level: one host port per channel, pool check and address
// decode at ingress, one arbiter per channel feeding its two subchannels, one
// response unit per port, and one register file and error log for all.
// Everything runs on clk with one asynchronous active-low reset.
module mch_top
  import mch_pkg::*;
#(
    parameter int NUM_HOSTS    = 16,
    parameter int NUM_CHANNELS = 2,
    parameter int QUEUE_DEPTH  = 32,
    parameter int RH_ENTRIES   = 16,
    localparam int NUM_PORTS   = NUM_CHANNELS,
    localparam int NUM_SUBCH   = NUM_CHANNELS * SUBCH_PER_CHANNEL
) (
    input logic clk,
    input logic rst_n,

    // Host requests
    input  logic     [NUM_PORTS-1:0]                host_mc_req_valid_i,
    input  mch_req_t [NUM_PORTS-1:0]                host_mc_req_i,
    input  logic     [NUM_PORTS-1:0][   LINE_W-1:0] host_mc_req_data_i,
    input  logic     [NUM_PORTS-1:0][   MASK_W-1:0] host_mc_req_byte_en_i,
    output logic     [NUM_PORTS-1:0][NUM_HOSTS-1:0] mc_host_credit_o,

    // Data responses
    output logic     [NUM_PORTS-1:0]             mc_host_rsp_data_valid_o,
    output mch_rsp_t [NUM_PORTS-1:0]             mc_host_rsp_data_o,
    output logic     [NUM_PORTS-1:0][LINE_W-1:0] mc_host_rsp_data_line_o,
    input  logic     [NUM_PORTS-1:0]             host_mc_rsp_data_ready_i,

    // No-data responses
    output logic     [NUM_PORTS-1:0] mc_host_rsp_nodata_valid_o,
    output mch_rsp_t [NUM_PORTS-1:0] mc_host_rsp_nodata_o,
    input  logic     [NUM_PORTS-1:0] host_mc_rsp_nodata_ready_i,

    // APB
    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    input  logic [APB_ADDR_W-1:0] apb_paddr_i,
    input  logic [APB_DATA_W-1:0] apb_pwdata_i,
    output logic [APB_DATA_W-1:0] apb_prdata_o,
    output logic                  apb_pready_o,
    output logic                  apb_pslverr_o,
    output logic                  mc_cpu_irq_o,

    // PHY, one interface per subchannel
    output mch_dfi_slots_t [NUM_SUBCH-1:0]                      mc_phy_cmd_o,
    output mch_dfi_beats_t [NUM_SUBCH-1:0]                      mc_phy_wrdata_o,
    output logic           [NUM_SUBCH-1:0][BEATS_PER_CYCLE-1:0] mc_phy_wrdata_en_o,
    input  mch_dfi_beats_t [NUM_SUBCH-1:0]                      phy_mc_rddata_i,
    input  logic           [NUM_SUBCH-1:0][BEATS_PER_CYCLE-1:0] phy_mc_rddata_valid_i,
    input  logic           [NUM_SUBCH-1:0]                      phy_mc_alert_n_i,
    input  logic           [NUM_SUBCH-1:0]                      phy_mc_init_complete_i
);

  // Configuration
  mch_timing_cfg_t regs_timing;
  logic regs_sub_retime;
  mch_map_cfg_t regs_map;
  logic regs_map_write;
  mch_pool_cfg_t regs_pool;
  mch_ingress_cfg_t regs_ingress;
  mch_arb_cfg_t regs_arb;
  mch_sched_cfg_t regs_sched;
  mch_refresh_cfg_t regs_refresh;
  mch_scrub_cfg_t regs_scrub;
  mch_errlog_cfg_t regs_log_cfg;
  mch_rh_cfg_t regs_rh;
  mch_raa_cfg_t regs_raa;
  logic [7:0] regs_replay_window;

  logic regs_init_start;
  logic [INIT_IDX_W:0] regs_init_length;
  mch_failed_chip_t [NUM_SUBCH-1:0] regs_failed_chip;
  logic [NUM_SUBCH-1:0][INIT_IDX_W-1:0] sub_regs_init_index;
  mch_init_entry_t [NUM_SUBCH-1:0] regs_sub_init_entry;
  mch_sub_status_t [NUM_SUBCH-1:0] sub_regs_status;
  logic [RETRY_LIMIT_W-1:0] regs_retry_limit;
  logic [READ_MARGIN_W-1:0] regs_read_margin;
  logic [NUM_SUBCH-1:0] sub_regs_failed;
  logic [NUM_SUBCH-1:0] sub_regs_alert;
  logic [NUM_PORTS-1:0][MAX_HOSTS-1:0][CREDIT_W-1:0] ingress_regs_pending;
  logic tick_refresh;

  // Error log
  mch_event_t [NUM_SUBCH-1:0] sub_log_event;
  mch_event_t [NUM_SUBCH-1:0] sub_log_replay_event;
  mch_event_t [NUM_SUBCH-1:0] sub_log_rh_event;
  logic [NUM_SUBCH-1:0][NUM_CHIPS-1:0][CHIP_COUNT_W-1:0] log_regs_chip_errors;
  mch_failed_chip_t [NUM_SUBCH-1:0] log_regs_mark;
  logic [NUM_SUBCH-1:0][OVERFLOW_W-1:0] log_regs_overflow;
  logic log_regs_record_valid;
  mch_record_t log_regs_record;
  logic [ADDR_W-1:0] log_regs_record_line;
  logic [RECORD_COUNT_W-1:0] log_regs_record_count;
  logic [LOST_COUNT_W-1:0] log_regs_lost;
  logic log_regs_record_added;
  logic regs_log_pop;
  logic [NUM_SUBCH-1:0][NUM_CHIPS-1:0] regs_log_count_clear;

  // Ingress to arbiters
  mch_ingress_new_t [NUM_PORTS-1:0] ingress_arb_new;
  mch_slot_sel_t [NUM_CHANNELS-1:0][NUM_PORTS-1:0] arb_ingress_grant;
  mch_ingress_hdr_t [NUM_PORTS-1:0][NUM_CHANNELS-1:0] ingress_arb_hdr;
  logic [NUM_PORTS-1:0][NUM_CHANNELS-1:0][LINE_W-1:0] ingress_arb_data;
  logic [NUM_PORTS-1:0][NUM_CHANNELS-1:0][MASK_W-1:0] ingress_arb_mask;
  mch_slot_sel_t [NUM_PORTS-1:0][NUM_CHANNELS-1:0] arb_ingress_grant_by_port;

  // Ingress errors to responses
  logic [NUM_PORTS-1:0] ingress_rsp_err_valid;
  mch_rsp_t [NUM_PORTS-1:0] ingress_rsp_err;
  logic [NUM_PORTS-1:0] rsp_ingress_err_ready;
  logic [NUM_PORTS-1:0] rsp_ingress_err_taken;

  // Arbiters to subchannels and responses
  mch_insert_t [NUM_SUBCH-1:0] arb_sub_insert;
  logic [NUM_CHANNELS-1:0][LINE_W-1:0] arb_sub_wdata;
  logic [NUM_CHANNELS-1:0][MASK_W-1:0] arb_sub_wmask;
  mch_release_t [NUM_SUBCH-1:0] sub_arb_release;
  logic [NUM_SUBCH-1:0] sub_arb_wr_block;
  logic [NUM_SUBCH-1:0] sub_arb_block;
  logic [NUM_CHANNELS-1:0] arb_rsp_cpl_valid;
  mch_rsp_t [NUM_CHANNELS-1:0] arb_rsp_cpl;
  logic [NUM_CHANNELS-1:0] rsp_arb_cpl_release;

  // Subchannel data responses
  logic [NUM_SUBCH-1:0] sub_rsp_valid;
  mch_rsp_t [NUM_SUBCH-1:0] sub_rsp;
  logic [NUM_SUBCH-1:0][LINE_W-1:0] sub_rsp_line;
  logic [NUM_SUBCH-1:0] rsp_sub_ready;

  mch_regs #(
      .NUM_HOSTS   (NUM_HOSTS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .QUEUE_DEPTH (QUEUE_DEPTH)
  ) u_regs (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .apb_psel_i             (apb_psel_i),
      .apb_penable_i          (apb_penable_i),
      .apb_pwrite_i           (apb_pwrite_i),
      .apb_paddr_i            (apb_paddr_i),
      .apb_pwdata_i           (apb_pwdata_i),
      .apb_prdata_o           (apb_prdata_o),
      .apb_pready_o           (apb_pready_o),
      .apb_pslverr_o          (apb_pslverr_o),
      .regs_cpu_irq_o         (mc_cpu_irq_o),
      .regs_timing_o          (regs_timing),
      .regs_sub_retime_o      (regs_sub_retime),
      .regs_map_o             (regs_map),
      .regs_map_write_o       (regs_map_write),
      .regs_pool_o            (regs_pool),
      .regs_ingress_o         (regs_ingress),
      .regs_arb_o             (regs_arb),
      .regs_sched_o           (regs_sched),
      .regs_refresh_o         (regs_refresh),
      .regs_scrub_o           (regs_scrub),
      .regs_log_cfg_o         (regs_log_cfg),
      .regs_rh_o              (regs_rh),
      .regs_raa_o             (regs_raa),
      .regs_replay_window_o   (regs_replay_window),
      .regs_retry_limit_o     (regs_retry_limit),
      .regs_read_margin_o     (regs_read_margin),
      .regs_failed_chip_o     (regs_failed_chip),
      .regs_init_start_o      (regs_init_start),
      .regs_init_length_o     (regs_init_length),
      .sub_regs_init_index_i  (sub_regs_init_index),
      .regs_sub_init_entry_o  (regs_sub_init_entry),
      .sub_regs_status_i      (sub_regs_status),
      .sub_regs_failed_i      (sub_regs_failed),
      .sub_regs_alert_i       (sub_regs_alert),
      .ingress_regs_pending_i (ingress_regs_pending),
      .log_regs_chip_errors_i (log_regs_chip_errors),
      .log_regs_mark_i        (log_regs_mark),
      .log_regs_overflow_i    (log_regs_overflow),
      .log_regs_record_valid_i(log_regs_record_valid),
      .log_regs_record_i      (log_regs_record),
      .log_regs_record_line_i (log_regs_record_line),
      .log_regs_record_count_i(log_regs_record_count),
      .log_regs_lost_i        (log_regs_lost),
      .log_regs_record_added_i(log_regs_record_added),
      .regs_log_pop_o         (regs_log_pop),
      .regs_log_count_clear_o (regs_log_count_clear)
  );

  mch_error_log #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_error_log (
      .clk(clk),
      .rst_n(rst_n),
      .sub_log_event_i(sub_log_event),
      .sub_log_replay_event_i(sub_log_replay_event),
      .sub_log_rh_event_i(sub_log_rh_event),
      .regs_log_cfg_i(regs_log_cfg),
      .regs_log_map_i(regs_map),
      .regs_log_map_write_i(regs_map_write),
      .regs_log_failed_chip_i(regs_failed_chip),
      .regs_log_count_clear_i(regs_log_count_clear),
      .regs_log_pop_i(regs_log_pop),
      .log_regs_chip_errors_o(log_regs_chip_errors),
      .log_regs_mark_o(log_regs_mark),
      .log_regs_overflow_o(log_regs_overflow),
      .log_regs_record_valid_o(log_regs_record_valid),
      .log_regs_record_o(log_regs_record),
      .log_regs_record_line_o(log_regs_record_line),
      .log_regs_record_count_o(log_regs_record_count),
      .log_regs_lost_o(log_regs_lost),
      .log_regs_record_added_o(log_regs_record_added)
  );

  mch_refresh_tick u_refresh_tick (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_tick_t_refi_i(regs_timing.t_refi),
      .regs_tick_enable_i(regs_refresh.enable),
      .tick_sub_refresh_o(tick_refresh)
  );

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_grant
      assign arb_ingress_grant_by_port[port][channel] = arb_ingress_grant[channel][port];
    end

    mch_ingress #(
        .NUM_HOSTS   (NUM_HOSTS),
        .NUM_CHANNELS(NUM_CHANNELS)
    ) u_ingress (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .host_ingress_valid_i   (host_mc_req_valid_i[port]),
        .host_ingress_req_i     (host_mc_req_i[port]),
        .host_ingress_data_i    (host_mc_req_data_i[port]),
        .host_ingress_byte_en_i (host_mc_req_byte_en_i[port]),
        .ingress_host_credit_o  (mc_host_credit_o[port]),
        .regs_ingress_pool_i    (regs_pool),
        .regs_ingress_map_i     (regs_map),
        .regs_ingress_cfg_i     (regs_ingress),
        .ingress_arb_new_o      (ingress_arb_new[port]),
        .arb_ingress_grant_i    (arb_ingress_grant_by_port[port]),
        .ingress_arb_hdr_o      (ingress_arb_hdr[port]),
        .ingress_arb_data_o     (ingress_arb_data[port]),
        .ingress_arb_mask_o     (ingress_arb_mask[port]),
        .ingress_rsp_err_valid_o(ingress_rsp_err_valid[port]),
        .ingress_rsp_err_o      (ingress_rsp_err[port]),
        .rsp_ingress_err_ready_i(rsp_ingress_err_ready[port]),
        .rsp_ingress_err_taken_i(rsp_ingress_err_taken[port]),
        .ingress_regs_pending_o (ingress_regs_pending[port])
    );
  end

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_channel
    mch_ingress_hdr_t [NUM_PORTS-1:0]             channel_hdr;
    logic             [NUM_PORTS-1:0][LINE_W-1:0] channel_data;
    logic             [NUM_PORTS-1:0][MASK_W-1:0] channel_mask;

    for (genvar port = 0; port < NUM_PORTS; port++) begin : g_copy
      assign channel_hdr[port]  = ingress_arb_hdr[port][channel];
      assign channel_data[port] = ingress_arb_data[port][channel];
      assign channel_mask[port] = ingress_arb_mask[port][channel];
    end

    mch_host_arbiter #(
        .NUM_HOSTS  (NUM_HOSTS),
        .NUM_PORTS  (NUM_PORTS),
        .QUEUE_DEPTH(QUEUE_DEPTH),
        .CHANNEL    (channel)
    ) u_arbiter (
        .clk                  (clk),
        .rst_n                (rst_n),
        .regs_arb_cfg_i       (regs_arb),
        .ingress_arb_new_i    (ingress_arb_new),
        .arb_ingress_grant_o  (arb_ingress_grant[channel]),
        .ingress_arb_hdr_i    (channel_hdr),
        .ingress_arb_data_i   (channel_data),
        .ingress_arb_mask_i   (channel_mask),
        .arb_sub_insert_o     (arb_sub_insert[SUBCH_PER_CHANNEL*channel+:SUBCH_PER_CHANNEL]),
        .arb_sub_wdata_o      (arb_sub_wdata[channel]),
        .arb_sub_wmask_o      (arb_sub_wmask[channel]),
        .sub_arb_release_i    (sub_arb_release[SUBCH_PER_CHANNEL*channel+:SUBCH_PER_CHANNEL]),
        .sub_arb_wr_block_i   (sub_arb_wr_block[SUBCH_PER_CHANNEL*channel+:SUBCH_PER_CHANNEL]),
        .sub_arb_block_i      (sub_arb_block[SUBCH_PER_CHANNEL*channel+:SUBCH_PER_CHANNEL]),
        .sub_arb_failed_i     (sub_regs_failed[SUBCH_PER_CHANNEL*channel+:SUBCH_PER_CHANNEL]),
        .arb_rsp_cpl_valid_o  (arb_rsp_cpl_valid[channel]),
        .arb_rsp_cpl_o        (arb_rsp_cpl[channel]),
        .rsp_arb_cpl_release_i(rsp_arb_cpl_release[channel])
    );

    for (genvar sub = 0; sub < SUBCH_PER_CHANNEL; sub++) begin : g_sub
      localparam int S = SUBCH_PER_CHANNEL * channel + sub;

      mch_subchannel #(
          .QUEUE_DEPTH(QUEUE_DEPTH),
          .RH_ENTRIES (RH_ENTRIES)
      ) u_subchannel (
          .clk                     (clk),
          .rst_n                   (rst_n),
          .arb_sub_insert_i        (arb_sub_insert[S]),
          .arb_sub_wdata_i         (arb_sub_wdata[channel]),
          .arb_sub_wmask_i         (arb_sub_wmask[channel]),
          .sub_arb_release_o       (sub_arb_release[S]),
          .sub_arb_wr_block_o      (sub_arb_wr_block[S]),
          .sub_arb_block_o         (sub_arb_block[S]),
          .sub_rsp_valid_o         (sub_rsp_valid[S]),
          .sub_rsp_o               (sub_rsp[S]),
          .sub_rsp_line_o          (sub_rsp_line[S]),
          .rsp_sub_ready_i         (rsp_sub_ready[S]),
          .regs_sub_timing_i       (regs_timing),
          .regs_sub_retime_i       (regs_sub_retime),
          .regs_sub_sched_i        (regs_sched),
          .regs_sub_refresh_i      (regs_refresh),
          .regs_sub_failed_chip_i  (regs_failed_chip[S]),
          .regs_sub_replay_window_i(regs_replay_window),
          .regs_sub_init_start_i   (regs_init_start),
          .regs_sub_init_length_i  (regs_init_length),
          .sub_regs_init_index_o   (sub_regs_init_index[S]),
          .regs_sub_init_entry_i   (regs_sub_init_entry[S]),
          .tick_sub_refresh_i      (tick_refresh),
          .regs_sub_scrub_i        (regs_scrub),
          .regs_sub_rh_i           (regs_rh),
          .regs_sub_raa_i          (regs_raa),
          .regs_sub_retry_limit_i  (regs_retry_limit),
          .regs_sub_read_margin_i  (regs_read_margin),
          .sub_log_event_o         (sub_log_event[S]),
          .sub_log_replay_event_o  (sub_log_replay_event[S]),
          .sub_log_rh_event_o      (sub_log_rh_event[S]),
          .sub_regs_status_o       (sub_regs_status[S]),
          .sub_regs_failed_o       (sub_regs_failed[S]),
          .sub_regs_alert_o        (sub_regs_alert[S]),
          .sub_phy_cmd_o           (mc_phy_cmd_o[S]),
          .sub_phy_wrdata_o        (mc_phy_wrdata_o[S]),
          .sub_phy_wrdata_en_o     (mc_phy_wrdata_en_o[S]),
          .phy_sub_rddata_i        (phy_mc_rddata_i[S]),
          .phy_sub_rddata_valid_i  (phy_mc_rddata_valid_i[S]),
          .phy_sub_alert_n_i       (phy_mc_alert_n_i[S]),
          .phy_sub_init_complete_i (phy_mc_init_complete_i[S])
      );
    end

    mch_response u_response (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .sub_rsp_valid_i        (sub_rsp_valid[SUBCH_PER_CHANNEL*channel+:SUBCH_PER_CHANNEL]),
        .sub_rsp_i              (sub_rsp[SUBCH_PER_CHANNEL*channel+:SUBCH_PER_CHANNEL]),
        .sub_rsp_line_i         (sub_rsp_line[SUBCH_PER_CHANNEL*channel+:SUBCH_PER_CHANNEL]),
        .rsp_sub_ready_o        (rsp_sub_ready[SUBCH_PER_CHANNEL*channel+:SUBCH_PER_CHANNEL]),
        .arb_rsp_cpl_valid_i    (arb_rsp_cpl_valid[channel]),
        .arb_rsp_cpl_i          (arb_rsp_cpl[channel]),
        .rsp_arb_cpl_release_o  (rsp_arb_cpl_release[channel]),
        .ingress_rsp_err_valid_i(ingress_rsp_err_valid[channel]),
        .ingress_rsp_err_i      (ingress_rsp_err[channel]),
        .rsp_ingress_err_ready_o(rsp_ingress_err_ready[channel]),
        .rsp_ingress_err_taken_o(rsp_ingress_err_taken[channel]),
        .rsp_host_data_valid_o  (mc_host_rsp_data_valid_o[channel]),
        .rsp_host_data_o        (mc_host_rsp_data_o[channel]),
        .rsp_host_data_line_o   (mc_host_rsp_data_line_o[channel]),
        .host_rsp_data_ready_i  (host_mc_rsp_data_ready_i[channel]),
        .rsp_host_nodata_valid_o(mc_host_rsp_nodata_valid_o[channel]),
        .rsp_host_nodata_o      (mc_host_rsp_nodata_o[channel]),
        .host_rsp_nodata_ready_i(host_mc_rsp_nodata_ready_i[channel])
    );
  end

endmodule
