// Read and write queues of one subchannel. The write queue owns the line
// compare and the tail of every line, and tells the read queue which write a
// new read hits. The read queue tells the write queue which DRAM reads are
// still outstanding, so that no WR passes an older read of its line.
module mch_queues
  import mch_pkg::*;
#(
    parameter int QUEUE_DEPTH = 32
) (
    input logic clk,
    input logic rst_n,

    input mch_insert_t                 arb_queue_insert_i,
    input logic            [AGE_W-1:0] regs_queue_age_cap_i,
    input mch_col_issue_t              sched_queue_issue_i,
    input mch_retire_t                 phy_queue_retire_i,
    input mch_fwd_done_t               rdp_queue_fwd_done_i,
    input mch_merge_done_t             wrp_queue_merge_done_i,

    output mch_sched_cand_t [QUEUE_DEPTH-1:0]                  queue_sched_rd_cand_o,
    output logic            [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] queue_sched_rd_older_o,
    output mch_sched_cand_t [QUEUE_DEPTH-1:0]                  queue_sched_wr_cand_o,
    output mch_sched_cand_t [QUEUE_DEPTH-1:0]                  queue_sched_mrd_cand_o,
    output logic            [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] queue_sched_wr_older_o,
    output logic            [       QIDX_W:0]                  queue_sched_rd_count_o,
    output logic            [       QIDX_W:0]                  queue_sched_wr_count_o,
    output logic                                               queue_ref_idle_o,

    output mch_wbuf_idx_t  queue_wrp_alloc_o,
    output mch_ret_alloc_t queue_rdp_ret_alloc_o,
    output mch_fwd_req_t   queue_rdp_fwd_req_o,
    input  logic           rdp_queue_fwd_ready_i,
    output mch_merge_req_t queue_wrp_merge_req_o,
    input  logic           wrp_queue_merge_ready_i,
    output mch_release_t   queue_arb_release_o
);

  mch_dram_addr_t                   wq_rq_compare_addr;
  logic                             wq_rq_hit;
  logic           [     QIDX_W-1:0] wq_rq_hit_index;
  logic           [QUEUE_DEPTH-1:0] wq_rq_full;
  logic           [QUEUE_DEPTH-1:0] rq_wq_pending;
  logic           [QUEUE_DEPTH-1:0] rq_wq_pending_match;
  mch_ret_alloc_t                   rq_rdp_ret_alloc;
  mch_ret_alloc_t                   wq_rdp_ret_alloc;
  logic                             rq_arb_release_valid;
  logic           [     HOST_W-1:0] rq_arb_release_host;
  logic                             wq_arb_release_valid;
  logic           [     HOST_W-1:0] wq_arb_release_host;

  // The scrubber is not attached yet, so its ports are tied off
  logic                             scrub_insert_ready;
  logic                             scrub_done_valid;
  logic                             scrub_done_cancelled;
  logic                             unused_scrub;

  mch_read_queue #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_read_queue (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .arb_queue_insert_i    (arb_queue_insert_i),
      .regs_queue_age_cap_i  (regs_queue_age_cap_i),
      .sched_queue_issue_i   (sched_queue_issue_i),
      .phy_queue_retire_i    (phy_queue_retire_i),
      .rdp_queue_fwd_done_i  (rdp_queue_fwd_done_i),
      .wq_rq_compare_addr_i  (wq_rq_compare_addr),
      .wq_rq_hit_i           (wq_rq_hit),
      .wq_rq_hit_index_i     (wq_rq_hit_index),
      .wq_rq_full_i          (wq_rq_full),
      .rq_wq_pending_o       (rq_wq_pending),
      .rq_wq_pending_match_o (rq_wq_pending_match),
      .queue_sched_rd_cand_o (queue_sched_rd_cand_o),
      .queue_sched_rd_older_o(queue_sched_rd_older_o),
      .queue_sched_rd_count_o(queue_sched_rd_count_o),
      .rq_rdp_ret_alloc_o    (rq_rdp_ret_alloc),
      .queue_rdp_fwd_req_o   (queue_rdp_fwd_req_o),
      .rdp_queue_fwd_ready_i (rdp_queue_fwd_ready_i),
      .rq_arb_release_valid_o(rq_arb_release_valid),
      .rq_arb_release_host_o (rq_arb_release_host)
  );

  mch_write_queue #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_write_queue (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .arb_queue_insert_i             (arb_queue_insert_i),
      .regs_queue_age_cap_i           (regs_queue_age_cap_i),
      .sched_queue_issue_i            (sched_queue_issue_i),
      .phy_queue_retire_i             (phy_queue_retire_i),
      .rdp_queue_fwd_done_i           (rdp_queue_fwd_done_i),
      .wrp_queue_merge_done_i         (wrp_queue_merge_done_i),
      .scrub_queue_insert_valid_i     (1'b0),
      .scrub_queue_insert_addr_i      ('0),
      .queue_scrub_insert_ready_o     (scrub_insert_ready),
      .scrub_queue_result_valid_i     (1'b0),
      .scrub_queue_result_write_back_i(1'b0),
      .queue_scrub_done_valid_o       (scrub_done_valid),
      .queue_scrub_done_cancelled_o   (scrub_done_cancelled),
      .wq_rq_compare_addr_o           (wq_rq_compare_addr),
      .wq_rq_hit_o                    (wq_rq_hit),
      .wq_rq_hit_index_o              (wq_rq_hit_index),
      .wq_rq_full_o                   (wq_rq_full),
      .rq_wq_pending_i                (rq_wq_pending),
      .rq_wq_pending_match_i          (rq_wq_pending_match),
      .queue_sched_wr_cand_o          (queue_sched_wr_cand_o),
      .queue_sched_mrd_cand_o         (queue_sched_mrd_cand_o),
      .queue_sched_wr_older_o         (queue_sched_wr_older_o),
      .queue_sched_wr_count_o         (queue_sched_wr_count_o),
      .queue_wrp_alloc_o              (queue_wrp_alloc_o),
      .queue_wrp_merge_req_o          (queue_wrp_merge_req_o),
      .wrp_queue_merge_ready_i        (wrp_queue_merge_ready_i),
      .wq_rdp_ret_alloc_o             (wq_rdp_ret_alloc),
      .wq_arb_release_valid_o         (wq_arb_release_valid),
      .wq_arb_release_host_o          (wq_arb_release_host)
  );

  assign unused_scrub = ^{scrub_insert_ready, scrub_done_valid, scrub_done_cancelled};

  // At most one RD issues per cycle, so at most one owner is valid
  assign queue_rdp_ret_alloc_o = rq_rdp_ret_alloc.valid ? rq_rdp_ret_alloc : wq_rdp_ret_alloc;

  assign queue_arb_release_o = '{
          rd_valid: rq_arb_release_valid,
          rd_host: rq_arb_release_host,
          wr_valid: wq_arb_release_valid,
          wr_host: wq_arb_release_host
      };

  assign queue_ref_idle_o = (queue_sched_rd_count_o == '0) && (queue_sched_wr_count_o == '0);

endmodule
