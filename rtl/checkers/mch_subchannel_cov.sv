// Cover points of one subchannel
module mch_subchannel_cov
  import mch_pkg::*;
#(
    parameter int QUEUE_DEPTH = 32,
    parameter int RH_ENTRIES  = 16
) (
    input logic                             clk,
    input logic                             rst_n,
    input mch_insert_t                      arb_sub_insert_i,
    input logic                             sub_rsp_valid_o,
    input mch_rsp_t                         sub_rsp_o,
    input logic                             rsp_sub_ready_i,
    input mch_refresh_cfg_t                 refresh_cfg_q,
    input mch_failed_chip_t                 regs_sub_failed_chip_i,
    input logic                             phy_sub_alert_n_i,
    input logic             [     QIDX_W:0] queue_sched_rd_count,
    input logic             [     QIDX_W:0] queue_sched_wr_count,
    input logic             [   DEBT_W-1:0] ref_regs_debt,
    input logic                             ref_regs_lost,
    input mch_col_issue_t                   sched_issue,
    input logic                             phy_sub_failed,
    input logic             [RET_SLOTS-1:0] rdp_sched_ret_free,
    input mch_fwd_req_t                     queue_rdp_fwd_req,
    input logic                             rdp_queue_fwd_ready,
    input mch_merge_done_t                  wrp_queue_merge_done,
    input logic                             scrub_queue_insert_valid,
    input mch_dram_addr_t                   scrub_queue_insert_addr,
    input logic                             queue_scrub_insert_ready,
    input logic                             scrub_queue_result_valid,
    input logic                             scrub_queue_result_write_back,
    input logic                             rh_regs_hot
);

  // A partial write, a read and a scrub of one line count as meeting when all
  // three arrived within this many cycles of each other.
  localparam int MEET_WINDOW = 64;
  localparam int WINDOW_W = 7;
  localparam logic [WINDOW_W-1:0] WINDOW_MAX = '1;

  // Last arrivals per kind
  logic scrub_accept;
  logic partial_insert;
  logic read_insert;
  logic write_insert;
  mch_dram_addr_t scrub_line_q;
  mch_dram_addr_t partial_line_q;
  mch_dram_addr_t read_line_q;
  mch_dram_addr_t write_line_q;
  logic [WINDOW_W-1:0] scrub_age_q;
  logic [WINDOW_W-1:0] partial_age_q;
  logic [WINDOW_W-1:0] read_age_q;
  logic [WINDOW_W-1:0] write_age_q;

  assign scrub_accept = scrub_queue_insert_valid && queue_scrub_insert_ready;
  assign partial_insert = arb_sub_insert_i.valid && arb_sub_insert_i.is_write
                          && arb_sub_insert_i.partial;
  assign read_insert = arb_sub_insert_i.valid && !arb_sub_insert_i.is_write;
  assign write_insert = arb_sub_insert_i.valid && arb_sub_insert_i.is_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_line_q <= '0;
      scrub_age_q  <= WINDOW_MAX;
    end else if (scrub_accept) begin
      scrub_line_q <= scrub_queue_insert_addr;
      scrub_age_q  <= '0;
    end else if (scrub_age_q != WINDOW_MAX) begin
      scrub_age_q <= scrub_age_q + WINDOW_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partial_line_q <= '0;
      partial_age_q  <= WINDOW_MAX;
    end else if (partial_insert) begin
      partial_line_q <= arb_sub_insert_i.dram;
      partial_age_q  <= '0;
    end else if (partial_age_q != WINDOW_MAX) begin
      partial_age_q <= partial_age_q + WINDOW_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_line_q <= '0;
      read_age_q  <= WINDOW_MAX;
    end else if (read_insert) begin
      read_line_q <= arb_sub_insert_i.dram;
      read_age_q  <= '0;
    end else if (read_age_q != WINDOW_MAX) begin
      read_age_q <= read_age_q + WINDOW_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_line_q <= '0;
      write_age_q  <= WINDOW_MAX;
    end else if (write_insert) begin
      write_line_q <= arb_sub_insert_i.dram;
      write_age_q  <= '0;
    end else if (write_age_q != WINDOW_MAX) begin
      write_age_q <= write_age_q + WINDOW_W'(1);
    end
  end

  logic three_meet;
  assign three_meet = (scrub_age_q < WINDOW_W'(MEET_WINDOW)) && (partial_age_q < WINDOW_W'(MEET_WINDOW))
                      && (read_age_q < WINDOW_W'(MEET_WINDOW)) && (scrub_line_q == partial_line_q)
                      && (scrub_line_q == read_line_q);

  // Corner cases
  c_partial_read_scrub_one_line :
  cover property (@(posedge clk) disable iff (!rst_n) three_meet);

  c_full_debt_read_burst :
  cover property (@(posedge clk) disable iff (!rst_n)
      (ref_regs_debt == DEBT_W'(MAX_REFRESH_DEBT))
      && (queue_sched_rd_count >= (QIDX_W + 1)'(QUEUE_DEPTH / 2)));

  c_alert_mid_write_drain :
  cover property (@(posedge clk) disable iff (!rst_n)
      sched_issue.valid && (sched_issue.src == SRC_WQ_WR) ##[1:8] !phy_sub_alert_n_i);

  c_chip_failed_reads_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(
      regs_sub_failed_chip_i.valid
  ) && (rdp_sched_ret_free != '1));

  // Refresh debt
  c_debt_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
      refresh_cfg_q.enable && (refresh_cfg_q.debt_limit != '0)
      && (ref_regs_debt == refresh_cfg_q.debt_limit));

  c_limit_below_debt :
  cover property (@(posedge clk) disable iff (!rst_n) ref_regs_debt > refresh_cfg_q.debt_limit);

  c_tick_lost :
  cover property (@(posedge clk) disable iff (!rst_n) ref_regs_lost);

  // Same-line rules
  c_read_forwarded_from_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      queue_rdp_fwd_req.valid && rdp_queue_fwd_ready);

  c_partial_merged_with_queued_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      wrp_queue_merge_done.valid && !wrp_queue_merge_done.src_is_buffer);

  c_partial_merged_with_buffer :
  cover property (@(posedge clk) disable iff (!rst_n)
      wrp_queue_merge_done.valid && wrp_queue_merge_done.src_is_buffer);

  c_partial_merged_poisoned :
  cover property (@(posedge clk) disable iff (!rst_n)
      wrp_queue_merge_done.valid && wrp_queue_merge_done.poisoned);

  c_write_after_write_one_line :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_insert && (write_age_q < WINDOW_W'(MEET_WINDOW))
      && (arb_sub_insert_i.dram == write_line_q));

  c_read_after_write_one_line :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_insert && (write_age_q < WINDOW_W'(MEET_WINDOW))
      && (arb_sub_insert_i.dram == write_line_q));

  c_scrub_write_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      scrub_queue_result_valid && scrub_queue_result_write_back);

  c_scrub_clean_line :
  cover property (@(posedge clk) disable iff (!rst_n)
      scrub_queue_result_valid && !scrub_queue_result_write_back);

  // Failed subchannel responses
  c_failed_read_poisoned :
  cover property (@(posedge clk) disable iff (!rst_n)
      phy_sub_failed && sub_rsp_valid_o && rsp_sub_ready_i && (sub_rsp_o.status == RSP_POISON));

  c_failed_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) phy_sub_failed && write_insert);

  // Parameter ends
  if (QUEUE_DEPTH == 8) begin : g_depth_8
    c_read_queue_full :
    cover property (@(posedge clk) disable iff (!rst_n)
        queue_sched_rd_count == (QIDX_W + 1)'(QUEUE_DEPTH));

    c_write_queue_full :
    cover property (@(posedge clk) disable iff (!rst_n)
        queue_sched_wr_count >= (QIDX_W + 1)'(QUEUE_DEPTH - 1));
  end

  if (QUEUE_DEPTH == 32) begin : g_depth_32
    c_read_queue_full :
    cover property (@(posedge clk) disable iff (!rst_n)
        queue_sched_rd_count == (QIDX_W + 1)'(QUEUE_DEPTH));

    c_write_queue_full :
    cover property (@(posedge clk) disable iff (!rst_n)
        queue_sched_wr_count >= (QIDX_W + 1)'(QUEUE_DEPTH - 1));
  end

  if (RH_ENTRIES == 4) begin : g_tracker_4
    c_row_hot :
    cover property (@(posedge clk) disable iff (!rst_n) rh_regs_hot);
  end

  if (RH_ENTRIES == 16) begin : g_tracker_16
    c_row_hot :
    cover property (@(posedge clk) disable iff (!rst_n) rh_regs_hot);
  end

endmodule

bind mch_subchannel mch_subchannel_cov #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .RH_ENTRIES (RH_ENTRIES)
) u_cov (.*);
