// One DDR5 subchannel: queues, scheduler with its timing tracker, refresh,
// patrol scrubber, PHY sequencer, and the write and read data paths. Requests
// arrive from the channel's arbiter already checked and decoded. Read lines
// leave through the data response stream, and write completions are sent by
// the arbiter.
module mch_subchannel
  import mch_pkg::*;
#(
    parameter int QUEUE_DEPTH = 32,
    parameter int RH_ENTRIES  = 16
) (
    input logic clk,
    input logic rst_n,

    // Arbiter
    input  mch_insert_t               arb_sub_insert_i,
    input  logic         [LINE_W-1:0] arb_sub_wdata_i,
    input  logic         [MASK_W-1:0] arb_sub_wmask_i,
    output mch_release_t              sub_arb_release_o,
    output logic                      sub_arb_wr_block_o,
    output logic                      sub_arb_block_o,

    // Data responses
    output logic                  sub_rsp_valid_o,
    output mch_rsp_t              sub_rsp_o,
    output logic     [LINE_W-1:0] sub_rsp_line_o,
    input  logic                  rsp_sub_ready_i,

    // Configuration and status
    input  mch_timing_cfg_t                      regs_sub_timing_i,
    input  logic                                 regs_sub_retime_i,
    input  mch_sched_cfg_t                       regs_sub_sched_i,
    input  mch_refresh_cfg_t                     regs_sub_refresh_i,
    input  mch_failed_chip_t                     regs_sub_failed_chip_i,
    input  logic             [              7:0] regs_sub_replay_window_i,
    input  logic             [RETRY_LIMIT_W-1:0] regs_sub_retry_limit_i,
    input  logic             [READ_MARGIN_W-1:0] regs_sub_read_margin_i,
    input  logic                                 regs_sub_init_start_i,
    input  logic             [     INIT_IDX_W:0] regs_sub_init_length_i,
    output logic             [   INIT_IDX_W-1:0] sub_regs_init_index_o,
    input  mch_init_entry_t                      regs_sub_init_entry_i,
    input  logic                                 tick_sub_refresh_i,
    input  mch_scrub_cfg_t                       regs_sub_scrub_i,
    input  mch_rh_cfg_t                          regs_sub_rh_i,
    input  mch_raa_cfg_t                         regs_sub_raa_i,
    output mch_sub_status_t                      sub_regs_status_o,

    // Alert recovery
    output logic sub_regs_failed_o,
    output logic sub_regs_alert_o,

    // Error events, each at most one per cycle
    output mch_event_t sub_log_event_o,
    output mch_event_t sub_log_replay_event_o,
    output mch_event_t sub_log_rh_event_o,

    // PHY
    output mch_dfi_slots_t                       sub_phy_cmd_o,
    output mch_dfi_beats_t                       sub_phy_wrdata_o,
    output logic           [BEATS_PER_CYCLE-1:0] sub_phy_wrdata_en_o,
    input  mch_dfi_beats_t                       phy_sub_rddata_i,
    input  logic           [BEATS_PER_CYCLE-1:0] phy_sub_rddata_valid_i,
    input  logic                                 phy_sub_alert_n_i,
    input  logic                                 phy_sub_init_complete_i
);

  // Configuration copies
  // Configuration is registered at the inputs, so that no input reaches deep
  // logic or an output in its own cycle. The scrub enable used to reach
  // sub_arb_block_o through the scrubber in a few gates. The copies hold the
  // register file's reset values, so both agree until the first write.
  localparam mch_timing_cfg_t TIMING_CFG_RESET = timing_cfg(TIMING_RESET, REFI_RESET);
  localparam mch_sched_cfg_t SCHED_CFG_RESET = sched_cfg_reset(QUEUE_DEPTH);
  localparam mch_rh_cfg_t RH_CFG_RESET = '{
      enable: 1'b0,
      rfm_all_bank: 1'b0,
      limit: RH_LIMIT_RESET,
      clear_period: RH_CLEAR_PERIOD_RESET
  };
  localparam mch_raa_cfg_t RAA_CFG_RESET = '{
      initial_threshold: RAA_INITIAL_RESET,
      max_threshold: RAA_MAX_RESET,
      ref_decrement: RAA_REF_DECREMENT_RESET
  };
  localparam mch_refresh_cfg_t REFRESH_CFG_RESET = '{
      enable: 1'b0,
      same_bank: 1'b0,
      debt_limit: DEBT_LIMIT_RESET
  };
  localparam mch_scrub_cfg_t SCRUB_CFG_RESET = '{
      enable: 1'b0,
      period: SCRUB_PERIOD_RESET,
      row_first: '0,
      row_last: SCRUB_LAST_RESET
  };

  mch_timing_cfg_t                      timing_cfg_q;
  mch_sched_cfg_t                       sched_cfg_q;
  mch_rh_cfg_t                          rh_cfg_q;
  mch_raa_cfg_t                         raa_cfg_q;
  mch_refresh_cfg_t                     refresh_cfg_q;
  mch_scrub_cfg_t                       scrub_cfg_q;
  logic             [              7:0] replay_window_q;
  logic             [RETRY_LIMIT_W-1:0] retry_limit_q;
  logic             [READ_MARGIN_W-1:0] read_margin_q;
  logic             [     INIT_IDX_W:0] init_length_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_cfg_q    <= TIMING_CFG_RESET;
      sched_cfg_q     <= SCHED_CFG_RESET;
      rh_cfg_q        <= RH_CFG_RESET;
      raa_cfg_q       <= RAA_CFG_RESET;
      refresh_cfg_q   <= REFRESH_CFG_RESET;
      scrub_cfg_q     <= SCRUB_CFG_RESET;
      replay_window_q <= REPLAY_WINDOW_RESET;
      retry_limit_q   <= RETRY_LIMIT_RESET;
      read_margin_q   <= READ_MARGIN_RESET;
      init_length_q   <= '0;
    end else begin
      timing_cfg_q    <= regs_sub_timing_i;
      sched_cfg_q     <= regs_sub_sched_i;
      rh_cfg_q        <= regs_sub_rh_i;
      raa_cfg_q       <= regs_sub_raa_i;
      refresh_cfg_q   <= regs_sub_refresh_i;
      scrub_cfg_q     <= regs_sub_scrub_i;
      replay_window_q <= regs_sub_replay_window_i;
      retry_limit_q   <= regs_sub_retry_limit_i;
      read_margin_q   <= regs_sub_read_margin_i;
      init_length_q   <= regs_sub_init_length_i;
    end
  end

  // Queues to scheduler
  mch_sched_cand_t [QUEUE_DEPTH-1:0]                  queue_sched_rd_cand;
  logic            [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] queue_sched_rd_older;
  mch_sched_cand_t [QUEUE_DEPTH-1:0]                  queue_sched_wr_cand;
  mch_sched_cand_t [QUEUE_DEPTH-1:0]                  queue_sched_mrd_cand;
  logic            [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] queue_sched_wr_older;
  logic            [QUEUE_DEPTH-1:0][  NUM_BANKS-1:0] queue_sched_rd_bank_sel;
  logic            [QUEUE_DEPTH-1:0][  NUM_BANKS-1:0] queue_sched_wr_bank_sel;
  logic            [       QIDX_W:0]                  queue_sched_rd_count;
  logic            [       QIDX_W:0]                  queue_sched_wr_count;
  logic                                               queue_ref_idle;

  // Scheduler outputs
  mch_sched_cmd_t  [            1:0]                  sched_phy_cmd;
  logic                                               sched_phy_act_scrub;
  mch_col_issue_t                                     sched_issue;
  logic                                               sched_ref_done;

  // Refresh
  mch_ref_req_t                                       ref_sched_req;
  logic            [  NUM_BANKS-1:0]                  ref_sched_act_block;
  mch_rfm_t                                           ref_rh_rfm;
  logic            [     DEBT_W-1:0]                  ref_regs_debt;
  logic                                               ref_regs_lost;

  // PHY sequencer
  mch_rd_half_t                                       phy_rdp_half;
  mch_retire_t                                        phy_retire;
  logic                                               phy_init_done;
  logic                                               phy_error;
  mch_act_report_t                                    phy_act;
  logic                                               phy_sched_hold;
  logic                                               phy_sched_stall;
  logic                                               phy_sched_settle;
  logic                                               sched_stall;
  mch_wbuf_idx_t                                      phy_wrp_replay;
  mch_ret_replay_t                                    phy_rdp_replay;
  logic                                               phy_sub_failed;
  logic                                               phy_regs_alert;
  mch_event_t                                         phy_log_event;

  // Row-hammer tracking
  mch_rfm_t                                           rh_ref_rfm_req;
  mch_hot_rows_t                                      rh_sched_hot;
  logic                                               rh_sched_hot_full;
  mch_event_t                                         rh_log_event;
  logic                                               rh_regs_hot;

  // Queues to data paths
  mch_wbuf_idx_t                                      queue_wrp_alloc;
  mch_ret_alloc_t                                     queue_rdp_ret_alloc;
  mch_fwd_req_t                                       queue_rdp_fwd_req;
  logic                                               rdp_queue_fwd_ready;
  mch_fwd_done_t                                      rdp_queue_fwd_done;
  mch_merge_req_t                                     queue_wrp_merge_req;
  logic                                               wrp_queue_merge_ready;
  mch_merge_done_t                                    wrp_queue_merge_done;
  logic                                               queue_rdp_failed;
  logic                                               queue_rdp_poison_valid;
  logic            [     HOST_W-1:0]                  queue_rdp_poison_host;
  logic            [      TAG_W-1:0]                  queue_rdp_poison_tag;
  logic                                               rdp_queue_poison_ready;

  // Between the data paths
  mch_wr_burst_t                                      wrp_phy_burst;
  logic            [  RET_SLOTS-1:0]                  rdp_sched_ret_free;
  mch_merge_line_t                                    rdp_wrp_merge_line;
  logic                                               wrp_rdp_merge_ready;
  mch_wbuf_idx_t                                      rdp_wrp_fwd_rd;
  logic                                               wrp_rdp_fwd_rd_ready;
  mch_fwd_line_t                                      wrp_rdp_fwd_line;

  // Scrubber
  logic                                               scrub_queue_insert_valid;
  mch_dram_addr_t                                     scrub_queue_insert_addr;
  logic                                               queue_scrub_insert_ready;
  logic                                               scrub_queue_result_valid;
  logic                                               scrub_queue_result_write_back;
  logic                                               queue_scrub_done_valid;
  logic                                               scrub_queue_late;
  logic                                               queue_scrub_busy;
  logic                                               scrub_arb_block;
  logic                                               wrp_arb_wr_block;
  logic                                               rdp_scrub_result_valid;
  logic                                               rdp_scrub_result_corrected;
  logic                                               scrub_regs_done;

  mch_queues #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_queues (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .arb_queue_insert_i             (arb_sub_insert_i),
      .regs_queue_age_cap_i           (sched_cfg_q.age_cap),
      .sched_queue_issue_i            (sched_issue),
      .phy_queue_retire_i             (phy_retire),
      .rdp_queue_fwd_done_i           (rdp_queue_fwd_done),
      .wrp_queue_merge_done_i         (wrp_queue_merge_done),
      .phy_queue_failed_i             (phy_sub_failed),
      .queue_sched_rd_cand_o          (queue_sched_rd_cand),
      .queue_sched_rd_older_o         (queue_sched_rd_older),
      .queue_sched_wr_cand_o          (queue_sched_wr_cand),
      .queue_sched_mrd_cand_o         (queue_sched_mrd_cand),
      .queue_sched_wr_older_o         (queue_sched_wr_older),
      .queue_sched_rd_bank_sel_o      (queue_sched_rd_bank_sel),
      .queue_sched_wr_bank_sel_o      (queue_sched_wr_bank_sel),
      .queue_sched_rd_count_o         (queue_sched_rd_count),
      .queue_sched_wr_count_o         (queue_sched_wr_count),
      .queue_ref_idle_o               (queue_ref_idle),
      .scrub_queue_insert_valid_i     (scrub_queue_insert_valid),
      .scrub_queue_insert_addr_i      (scrub_queue_insert_addr),
      .queue_scrub_insert_ready_o     (queue_scrub_insert_ready),
      .scrub_queue_result_valid_i     (scrub_queue_result_valid),
      .scrub_queue_result_write_back_i(scrub_queue_result_write_back),
      .queue_scrub_done_valid_o       (queue_scrub_done_valid),
      .scrub_queue_late_i             (scrub_queue_late),
      .queue_scrub_busy_o             (queue_scrub_busy),
      .queue_wrp_alloc_o              (queue_wrp_alloc),
      .queue_rdp_ret_alloc_o          (queue_rdp_ret_alloc),
      .queue_rdp_fwd_req_o            (queue_rdp_fwd_req),
      .rdp_queue_fwd_ready_i          (rdp_queue_fwd_ready),
      .queue_rdp_poison_valid_o       (queue_rdp_poison_valid),
      .queue_rdp_poison_host_o        (queue_rdp_poison_host),
      .queue_rdp_poison_tag_o         (queue_rdp_poison_tag),
      .rdp_queue_poison_ready_i       (rdp_queue_poison_ready),
      .queue_rdp_failed_o             (queue_rdp_failed),
      .queue_wrp_merge_req_o          (queue_wrp_merge_req),
      .wrp_queue_merge_ready_i        (wrp_queue_merge_ready),
      .queue_arb_release_o            (sub_arb_release_o)
  );

  mch_scrubber #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_scrubber (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .regs_scrub_cfg_i               (scrub_cfg_q),
      .phy_scrub_init_done_i          (phy_init_done),
      .phy_scrub_failed_i             (phy_sub_failed),
      .scrub_queue_insert_valid_o     (scrub_queue_insert_valid),
      .scrub_queue_insert_addr_o      (scrub_queue_insert_addr),
      .queue_scrub_insert_ready_i     (queue_scrub_insert_ready),
      .scrub_queue_result_valid_o     (scrub_queue_result_valid),
      .scrub_queue_result_write_back_o(scrub_queue_result_write_back),
      .queue_scrub_done_valid_i       (queue_scrub_done_valid),
      .scrub_queue_late_o             (scrub_queue_late),
      .scrub_arb_block_o              (scrub_arb_block),
      .rdp_scrub_result_valid_i       (rdp_scrub_result_valid),
      .rdp_scrub_result_corrected_i   (rdp_scrub_result_corrected),
      .wrp_scrub_merge_done_i         (wrp_queue_merge_done),
      .scrub_regs_done_o              (scrub_regs_done)
  );

  mch_scheduler #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_scheduler (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_sched_timing_i      (timing_cfg_q),
      .regs_sched_cfg_i         (sched_cfg_q),
      .phy_sched_init_done_i    (phy_init_done),
      .phy_sched_hold_i         (phy_sched_hold),
      .phy_sched_stall_i        (sched_stall),
      .queue_sched_rd_cand_i    (queue_sched_rd_cand),
      .queue_sched_rd_older_i   (queue_sched_rd_older),
      .queue_sched_wr_cand_i    (queue_sched_wr_cand),
      .queue_sched_mrd_cand_i   (queue_sched_mrd_cand),
      .queue_sched_wr_older_i   (queue_sched_wr_older),
      .queue_sched_rd_bank_sel_i(queue_sched_rd_bank_sel),
      .queue_sched_wr_bank_sel_i(queue_sched_wr_bank_sel),
      .queue_sched_rd_count_i   (queue_sched_rd_count),
      .queue_sched_wr_count_i   (queue_sched_wr_count),
      .rdp_sched_ret_free_i     (rdp_sched_ret_free),
      .ref_sched_req_i          (ref_sched_req),
      .sched_ref_done_o         (sched_ref_done),
      .rh_sched_hot_i           (rh_sched_hot),
      .rh_sched_hot_full_i      (rh_sched_hot_full),
      .ref_sched_act_block_i    (ref_sched_act_block),
      .sched_queue_issue_o      (sched_issue),
      .sched_phy_cmd_o          (sched_phy_cmd),
      .sched_phy_act_scrub_o    (sched_phy_act_scrub)
  );

  mch_refresh u_refresh (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_ref_cfg_i       (refresh_cfg_q),
      .regs_ref_timing_i    (timing_cfg_q),
      .regs_ref_rh_i        (rh_cfg_q),
      .regs_ref_raa_i       (raa_cfg_q),
      .tick_ref_refresh_i   (tick_sub_refresh_i),
      .phy_ref_init_done_i  (phy_init_done),
      .phy_ref_failed_i     (phy_sub_failed),
      .phy_ref_act_i        (phy_act),
      .queue_ref_idle_i     (queue_ref_idle),
      .sched_ref_done_i     (sched_ref_done),
      .rh_ref_rfm_req_i     (rh_ref_rfm_req),
      .ref_sched_req_o      (ref_sched_req),
      .ref_sched_act_block_o(ref_sched_act_block),
      .ref_rh_rfm_o         (ref_rh_rfm),
      .ref_regs_debt_o      (ref_regs_debt),
      .ref_regs_lost_o      (ref_regs_lost)
  );

  mch_rh_tracker #(
      .RH_ENTRIES(RH_ENTRIES)
  ) u_rh_tracker (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_rh_cfg_i      (rh_cfg_q),
      .phy_rh_act_i       (phy_act),
      .tick_rh_refresh_i  (tick_sub_refresh_i),
      .ref_rh_rfm_i       (ref_rh_rfm),
      .rh_sched_hot_o     (rh_sched_hot),
      .rh_sched_hot_full_o(rh_sched_hot_full),
      .rh_ref_rfm_req_o   (rh_ref_rfm_req),
      .rh_log_event_o     (rh_log_event),
      .rh_regs_hot_o      (rh_regs_hot)
  );

  // Timing write settle
  // A command driven in t + 2 is placed in t, so every placement from the
  // write's access phase t on is dropped until the sequencer's guard has
  // waited out the largest new distance. The register file's flag is high in
  // t itself, and the guard's settle follows from t + 1.
  assign sched_stall = phy_sched_stall || regs_sub_retime_i || phy_sched_settle;

  mch_phy_seq u_phy_seq (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_phy_timing_i       (timing_cfg_q),
      .regs_phy_retime_i       (regs_sub_retime_i),
      .regs_phy_replay_window_i(replay_window_q),
      .regs_phy_retry_limit_i  (retry_limit_q),
      .regs_phy_read_margin_i  (read_margin_q),
      .regs_phy_init_start_i   (regs_sub_init_start_i),
      .regs_phy_init_length_i  (init_length_q),
      .phy_regs_init_index_o   (sub_regs_init_index_o),
      .regs_phy_init_entry_i   (regs_sub_init_entry_i),
      .sched_phy_cmd_i         (sched_phy_cmd),
      .sched_phy_act_scrub_i   (sched_phy_act_scrub),
      .phy_sched_hold_o        (phy_sched_hold),
      .phy_sched_stall_o       (phy_sched_stall),
      .phy_sched_settle_o      (phy_sched_settle),
      .wrp_phy_burst_i         (wrp_phy_burst),
      .phy_wrp_replay_o        (phy_wrp_replay),
      .phy_rdp_half_o          (phy_rdp_half),
      .phy_rdp_replay_o        (phy_rdp_replay),
      .phy_retire_o            (phy_retire),
      .phy_init_done_o         (phy_init_done),
      .phy_error_o             (phy_error),
      .phy_act_o               (phy_act),
      .phy_sub_failed_o        (phy_sub_failed),
      .phy_regs_alert_o        (phy_regs_alert),
      .phy_log_event_o         (phy_log_event),
      .seq_dfi_cmd_o           (sub_phy_cmd_o),
      .seq_dfi_wrdata_o        (sub_phy_wrdata_o),
      .seq_dfi_wrdata_en_o     (sub_phy_wrdata_en_o),
      .dfi_seq_rddata_i        (phy_sub_rddata_i),
      .dfi_seq_rddata_valid_i  (phy_sub_rddata_valid_i),
      .dfi_seq_alert_n_i       (phy_sub_alert_n_i),
      .dfi_seq_init_complete_i (phy_sub_init_complete_i)
  );

  mch_write_path #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_write_path (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .arb_wrp_insert_i       (arb_sub_insert_i),
      .arb_wrp_wdata_i        (arb_sub_wdata_i),
      .arb_wrp_wmask_i        (arb_sub_wmask_i),
      .queue_wrp_alloc_i      (queue_wrp_alloc),
      .sched_wrp_issue_i      (sched_issue),
      .phy_wrp_replay_i       (phy_wrp_replay),
      .queue_wrp_merge_req_i  (queue_wrp_merge_req),
      .wrp_queue_merge_ready_o(wrp_queue_merge_ready),
      .wrp_queue_merge_done_o (wrp_queue_merge_done),
      .rdp_wrp_merge_line_i   (rdp_wrp_merge_line),
      .wrp_rdp_merge_ready_o  (wrp_rdp_merge_ready),
      .rdp_wrp_fwd_rd_i       (rdp_wrp_fwd_rd),
      .wrp_rdp_fwd_rd_ready_o (wrp_rdp_fwd_rd_ready),
      .wrp_rdp_fwd_line_o     (wrp_rdp_fwd_line),
      .wrp_phy_burst_o        (wrp_phy_burst),
      .wrp_arb_wr_block_o     (wrp_arb_wr_block)
  );

  mch_read_path u_read_path (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .regs_rdp_failed_chip_i      (regs_sub_failed_chip_i),
      .phy_rdp_half_i              (phy_rdp_half),
      .phy_rdp_replay_i            (phy_rdp_replay),
      .phy_rdp_retire_i            (phy_retire),
      .queue_rdp_ret_alloc_i       (queue_rdp_ret_alloc),
      .queue_rdp_failed_i          (queue_rdp_failed),
      .queue_rdp_poison_valid_i    (queue_rdp_poison_valid),
      .queue_rdp_poison_host_i     (queue_rdp_poison_host),
      .queue_rdp_poison_tag_i      (queue_rdp_poison_tag),
      .rdp_queue_poison_ready_o    (rdp_queue_poison_ready),
      .queue_rdp_fwd_req_i         (queue_rdp_fwd_req),
      .rdp_queue_fwd_ready_o       (rdp_queue_fwd_ready),
      .rdp_queue_fwd_done_o        (rdp_queue_fwd_done),
      .rdp_sched_ret_free_o        (rdp_sched_ret_free),
      .rdp_wrp_merge_line_o        (rdp_wrp_merge_line),
      .wrp_rdp_merge_ready_i       (wrp_rdp_merge_ready),
      .rdp_wrp_fwd_rd_o            (rdp_wrp_fwd_rd),
      .wrp_rdp_fwd_rd_ready_i      (wrp_rdp_fwd_rd_ready),
      .wrp_rdp_fwd_line_i          (wrp_rdp_fwd_line),
      .rdp_rsp_valid_o             (sub_rsp_valid_o),
      .rdp_rsp_o                   (sub_rsp_o),
      .rdp_rsp_line_o              (sub_rsp_line_o),
      .rsp_rdp_ready_i             (rsp_sub_ready_i),
      .rdp_scrub_result_valid_o    (rdp_scrub_result_valid),
      .rdp_scrub_result_corrected_o(rdp_scrub_result_corrected),
      .rdp_log_event_o             (sub_log_event_o)
  );

  assign sub_regs_failed_o = phy_sub_failed;
  assign sub_regs_alert_o = phy_regs_alert;

  // A late scrub bars every host request until it has its entry
  assign sub_arb_wr_block_o = wrp_arb_wr_block;
  assign sub_arb_block_o = scrub_arb_block;

  // Command events go to the error log on two ports of their own
  assign sub_log_replay_event_o = phy_log_event;
  assign sub_log_rh_event_o = rh_log_event;

  assign sub_regs_status_o = '{
          init_done: phy_init_done,
          idle: queue_ref_idle,
          refresh_debt: ref_regs_debt,
          refresh_lost: ref_regs_lost,
          scrub_done: scrub_regs_done,
          phy_error: phy_error,
          rh_hot: rh_regs_hot,
          scrub_busy: queue_scrub_busy
      };

endmodule
