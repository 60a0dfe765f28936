// Read and write queues of one subchannel. The write queue owns the line
// compare and the tail of every line, and tells the read queue which write a
// new read hits. The read queue tells the write queue which DRAM reads are
// still outstanding, so that no WR passes an older read of its line. The
// last write entry belongs to the scrubber.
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
    input logic                        phy_queue_failed_i,

    output mch_sched_cand_t [QUEUE_DEPTH-1:0]                  queue_sched_rd_cand_o,
    output logic            [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] queue_sched_rd_older_o,
    output logic            [QUEUE_DEPTH-1:0][  NUM_BANKS-1:0] queue_sched_rd_bank_sel_o,
    output mch_sched_cand_t [QUEUE_DEPTH-1:0]                  queue_sched_wr_cand_o,
    output mch_sched_cand_t [QUEUE_DEPTH-1:0]                  queue_sched_mrd_cand_o,
    output logic            [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] queue_sched_wr_older_o,
    output logic            [QUEUE_DEPTH-1:0][  NUM_BANKS-1:0] queue_sched_wr_bank_sel_o,
    output logic            [       QIDX_W:0]                  queue_sched_rd_count_o,
    output logic            [       QIDX_W:0]                  queue_sched_wr_count_o,
    output logic                                               queue_ref_idle_o,

    // Scrubber
    input  logic           scrub_queue_insert_valid_i,
    input  mch_dram_addr_t scrub_queue_insert_addr_i,
    output logic           queue_scrub_insert_ready_o,
    input  logic           scrub_queue_result_valid_i,
    input  logic           scrub_queue_result_write_back_i,
    output logic           queue_scrub_done_valid_o,
    input  logic           scrub_queue_late_i,
    output logic           queue_scrub_busy_o,

    output mch_wbuf_idx_t               queue_wrp_alloc_o,
    output mch_ret_alloc_t              queue_rdp_ret_alloc_o,
    output mch_fwd_req_t                queue_rdp_fwd_req_o,
    input  logic                        rdp_queue_fwd_ready_i,
    output logic                        queue_rdp_poison_valid_o,
    output logic           [HOST_W-1:0] queue_rdp_poison_host_o,
    output logic           [ TAG_W-1:0] queue_rdp_poison_tag_o,
    input  logic                        rdp_queue_poison_ready_i,
    output logic                        queue_rdp_failed_o,
    output mch_merge_req_t              queue_wrp_merge_req_o,
    input  logic                        wrp_queue_merge_ready_i,
    output mch_release_t                queue_arb_release_o
);

  mch_dram_addr_t                   wq_rq_compare_addr;
  logic                             wq_rq_hit;
  logic           [     QIDX_W-1:0] wq_rq_hit_index;
  logic           [QUEUE_DEPTH-1:0] wq_rq_full;
  logic           [QUEUE_DEPTH-1:0] rq_wq_pending;
  logic           [QUEUE_DEPTH-1:0] rq_wq_pending_match;
  mch_wbuf_idx_t                    rq_wq_unlink;
  mch_ret_alloc_t                   rq_rdp_ret_alloc;
  mch_ret_alloc_t                   wq_rdp_ret_alloc;
  logic                             rq_arb_release_valid;
  logic           [     HOST_W-1:0] rq_arb_release_host;
  logic                             wq_arb_release_valid;
  logic           [     HOST_W-1:0] wq_arb_release_host;

  localparam int INDEX_W = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1;

  logic               scrub_done_cancelled;
  logic               wq_host_idle;
  logic [INDEX_W-1:0] issue_index;
  logic               unused_scrub;

  // The queues act on a failure only after the scheduler's pipeline and the
  // decoder have drained, so that no issue or decoded line can meet an entry
  // or slot that the failure already gave up. Inserts see the failure at once.
  localparam int SETTLE_CYCLES = 8;
  localparam int SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  logic [SETTLE_W-1:0] settle_count_q;
  logic                failed_settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_count_q <= '0;
    end else if (phy_queue_failed_i && !failed_settled) begin
      settle_count_q <= settle_count_q + SETTLE_W'(1);
    end
  end

  assign failed_settled = (settle_count_q == SETTLE_W'(SETTLE_CYCLES));
  assign queue_rdp_failed_o = failed_settled;

  mch_read_queue #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_read_queue (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .arb_queue_insert_i       (arb_queue_insert_i),
      .regs_queue_age_cap_i     (regs_queue_age_cap_i),
      .sched_queue_issue_i      (sched_queue_issue_i),
      .phy_queue_retire_i       (phy_queue_retire_i),
      .rdp_queue_fwd_done_i     (rdp_queue_fwd_done_i),
      .phy_queue_failed_i       (phy_queue_failed_i),
      .failed_settled_i         (failed_settled),
      .wq_rq_compare_addr_i     (wq_rq_compare_addr),
      .wq_rq_hit_i              (wq_rq_hit),
      .wq_rq_hit_index_i        (wq_rq_hit_index),
      .wq_rq_full_i             (wq_rq_full),
      .rq_wq_pending_o          (rq_wq_pending),
      .rq_wq_pending_match_o    (rq_wq_pending_match),
      .rq_wq_unlink_o           (rq_wq_unlink),
      .queue_sched_rd_cand_o    (queue_sched_rd_cand_o),
      .queue_sched_rd_older_o   (queue_sched_rd_older_o),
      .queue_sched_rd_bank_sel_o(queue_sched_rd_bank_sel_o),
      .queue_sched_rd_count_o   (queue_sched_rd_count_o),
      .rq_rdp_ret_alloc_o       (rq_rdp_ret_alloc),
      .queue_rdp_fwd_req_o      (queue_rdp_fwd_req_o),
      .rdp_queue_fwd_ready_i    (rdp_queue_fwd_ready_i),
      .queue_rdp_poison_valid_o (queue_rdp_poison_valid_o),
      .queue_rdp_poison_host_o  (queue_rdp_poison_host_o),
      .queue_rdp_poison_tag_o   (queue_rdp_poison_tag_o),
      .rdp_queue_poison_ready_i (rdp_queue_poison_ready_i),
      .rq_arb_release_valid_o   (rq_arb_release_valid),
      .rq_arb_release_host_o    (rq_arb_release_host)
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
      .phy_queue_failed_i             (phy_queue_failed_i),
      .failed_settled_i               (failed_settled),
      .scrub_queue_insert_valid_i     (scrub_queue_insert_valid_i),
      .scrub_queue_insert_addr_i      (scrub_queue_insert_addr_i),
      .queue_scrub_insert_ready_o     (queue_scrub_insert_ready_o),
      .scrub_queue_result_valid_i     (scrub_queue_result_valid_i),
      .scrub_queue_result_write_back_i(scrub_queue_result_write_back_i),
      .queue_scrub_done_valid_o       (queue_scrub_done_valid_o),
      .queue_scrub_done_cancelled_o   (scrub_done_cancelled),
      .scrub_queue_late_i             (scrub_queue_late_i),
      .queue_scrub_busy_o             (queue_scrub_busy_o),
      .wq_rq_compare_addr_o           (wq_rq_compare_addr),
      .wq_rq_hit_o                    (wq_rq_hit),
      .wq_rq_hit_index_o              (wq_rq_hit_index),
      .wq_rq_full_o                   (wq_rq_full),
      .rq_wq_pending_i                (rq_wq_pending),
      .rq_wq_pending_match_i          (rq_wq_pending_match),
      .rq_wq_unlink_i                 (rq_wq_unlink),
      .queue_sched_wr_cand_o          (queue_sched_wr_cand_o),
      .queue_sched_mrd_cand_o         (queue_sched_mrd_cand_o),
      .queue_sched_wr_older_o         (queue_sched_wr_older_o),
      .queue_sched_wr_bank_sel_o      (queue_sched_wr_bank_sel_o),
      .queue_sched_wr_count_o         (queue_sched_wr_count_o),
      .wq_host_idle_o                 (wq_host_idle),
      .queue_wrp_alloc_o              (queue_wrp_alloc_o),
      .queue_wrp_merge_req_o          (queue_wrp_merge_req_o),
      .wrp_queue_merge_ready_i        (wrp_queue_merge_ready_i),
      .wq_rdp_ret_alloc_o             (wq_rdp_ret_alloc),
      .wq_arb_release_valid_o         (wq_arb_release_valid),
      .wq_arb_release_host_o          (wq_arb_release_host)
  );

  assign unused_scrub = scrub_done_cancelled;

  // At most one RD issues per cycle, so at most one owner is valid. The DRAM
  // address comes from the issued entry's candidate.
  assign issue_index  = sched_queue_issue_i.index[INDEX_W-1:0];

  always_comb begin
    queue_rdp_ret_alloc_o = rq_rdp_ret_alloc.valid ? rq_rdp_ret_alloc : wq_rdp_ret_alloc;
    queue_rdp_ret_alloc_o.dram = rq_rdp_ret_alloc.valid ? queue_sched_rd_cand_o[issue_index].dram
                                                        : queue_sched_mrd_cand_o[issue_index].dram;
  end

  assign queue_arb_release_o = '{
          rd_valid: rq_arb_release_valid,
          rd_host: rq_arb_release_host,
          wr_valid: wq_arb_release_valid,
          wr_host: wq_arb_release_host
      };

  // Idle counts host requests only, so a scrub never holds back a refresh
  assign queue_ref_idle_o = (queue_sched_rd_count_o == '0) && wq_host_idle;

endmodule
