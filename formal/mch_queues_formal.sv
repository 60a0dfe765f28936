// Subchannel queues at proof size with their conservation properties: two
// lines, two hosts and narrow indices
module mch_queues_formal
  import mch_pkg::*;
#(
    parameter  int QUEUE_DEPTH = 4,
    localparam int INDEX_W     = $clog2(QUEUE_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic insert_valid_i,
    input logic insert_write_i,
    input logic insert_partial_i,
    input logic insert_host_i,
    input logic insert_line_i,

    input logic                       issue_valid_i,
    input mch_cmd_src_e               issue_src_i,
    input logic         [INDEX_W-1:0] issue_index_i,

    input logic                       retire_valid_i,
    input mch_cmd_src_e               retire_src_i,
    input logic         [INDEX_W-1:0] retire_index_i,

    input logic               fwd_done_valid_i,
    input logic [INDEX_W-1:0] fwd_done_rq_index_i,
    input logic [INDEX_W-1:0] fwd_done_wq_index_i,
    input logic               fwd_ready_i,

    input logic               merge_done_valid_i,
    input logic [INDEX_W-1:0] merge_done_dst_index_i,
    input logic               merge_done_from_buffer_i,
    input logic [INDEX_W-1:0] merge_done_src_index_i,
    input logic               merge_done_poisoned_i,
    input logic               merge_ready_i,

    input logic scrub_insert_valid_i,
    input logic scrub_insert_line_i,
    input logic scrub_result_valid_i,
    input logic scrub_result_write_back_i,
    input logic scrub_late_i,

    input logic failed_i,
    input logic poison_ready_i
);

  // Narrow inputs widened to the queue's ports
  mch_insert_t     arb_queue_insert;
  mch_col_issue_t  sched_queue_issue;
  mch_retire_t     phy_queue_retire;
  mch_fwd_done_t   rdp_queue_fwd_done;
  mch_merge_done_t wrp_queue_merge_done;
  mch_dram_addr_t  scrub_queue_insert_addr;

  always_comb begin
    arb_queue_insert                   = '0;
    arb_queue_insert.valid             = insert_valid_i;
    arb_queue_insert.is_write          = insert_write_i;
    arb_queue_insert.partial           = insert_write_i && insert_partial_i;
    arb_queue_insert.host              = HOST_W'(insert_host_i);
    arb_queue_insert.dram.col[0]       = insert_line_i;

    sched_queue_issue                  = '0;
    sched_queue_issue.valid            = issue_valid_i;
    sched_queue_issue.src              = issue_src_i;
    sched_queue_issue.index            = QIDX_W'(issue_index_i);

    phy_queue_retire                   = '0;
    phy_queue_retire.valid             = retire_valid_i;
    phy_queue_retire.src               = retire_src_i;
    phy_queue_retire.index             = QIDX_W'(retire_index_i);

    rdp_queue_fwd_done                 = '0;
    rdp_queue_fwd_done.valid           = fwd_done_valid_i;
    rdp_queue_fwd_done.rq_index        = QIDX_W'(fwd_done_rq_index_i);
    rdp_queue_fwd_done.wq_index        = QIDX_W'(fwd_done_wq_index_i);

    wrp_queue_merge_done               = '0;
    wrp_queue_merge_done.valid         = merge_done_valid_i;
    wrp_queue_merge_done.dst_index     = QIDX_W'(merge_done_dst_index_i);
    wrp_queue_merge_done.src_is_buffer = merge_done_from_buffer_i;
    wrp_queue_merge_done.src_index     = QIDX_W'(merge_done_src_index_i);
    wrp_queue_merge_done.poisoned      = merge_done_poisoned_i;

    scrub_queue_insert_addr            = '0;
    scrub_queue_insert_addr.col[0]     = scrub_insert_line_i;
  end

  mch_sched_cand_t [QUEUE_DEPTH-1:0]                  queue_sched_rd_cand;
  logic            [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] queue_sched_rd_older;
  mch_sched_cand_t [QUEUE_DEPTH-1:0]                  queue_sched_wr_cand;
  mch_sched_cand_t [QUEUE_DEPTH-1:0]                  queue_sched_mrd_cand;
  logic            [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] queue_sched_wr_older;
  logic            [       QIDX_W:0]                  queue_sched_rd_count;
  logic            [       QIDX_W:0]                  queue_sched_wr_count;
  logic                                               queue_ref_idle;
  mch_wbuf_idx_t                                      queue_wrp_alloc;
  mch_ret_alloc_t                                     queue_rdp_ret_alloc;
  mch_fwd_req_t                                       queue_rdp_fwd_req;
  mch_merge_req_t                                     queue_wrp_merge_req;
  mch_release_t                                       queue_arb_release;
  logic                                               queue_scrub_insert_ready;
  logic                                               queue_scrub_done_valid;
  logic                                               queue_rdp_poison_valid;
  logic            [         HOST_W-1:0]              queue_rdp_poison_host;
  logic                                               queue_rdp_failed;

  mch_queues #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_queues (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .arb_queue_insert_i     (arb_queue_insert),
      .regs_queue_age_cap_i   ('0),
      .sched_queue_issue_i    (sched_queue_issue),
      .phy_queue_retire_i     (phy_queue_retire),
      .rdp_queue_fwd_done_i   (rdp_queue_fwd_done),
      .wrp_queue_merge_done_i (wrp_queue_merge_done),
      .phy_queue_failed_i     (failed_i),
      .queue_sched_rd_cand_o  (queue_sched_rd_cand),
      .queue_sched_rd_older_o (queue_sched_rd_older),
      .queue_sched_wr_cand_o  (queue_sched_wr_cand),
      .queue_sched_mrd_cand_o (queue_sched_mrd_cand),
      .queue_sched_wr_older_o (queue_sched_wr_older),
      .queue_sched_rd_count_o (queue_sched_rd_count),
      .queue_sched_wr_count_o (queue_sched_wr_count),
      .queue_ref_idle_o       (queue_ref_idle),

      .scrub_queue_insert_valid_i     (scrub_insert_valid_i),
      .scrub_queue_insert_addr_i      (scrub_queue_insert_addr),
      .queue_scrub_insert_ready_o     (queue_scrub_insert_ready),
      .scrub_queue_result_valid_i     (scrub_result_valid_i),
      .scrub_queue_result_write_back_i(scrub_result_write_back_i),
      .queue_scrub_done_valid_o       (queue_scrub_done_valid),
      .scrub_queue_late_i             (scrub_late_i),
      .queue_scrub_busy_o             (),

      .queue_wrp_alloc_o      (queue_wrp_alloc),
      .queue_rdp_ret_alloc_o  (queue_rdp_ret_alloc),
      .queue_rdp_fwd_req_o    (queue_rdp_fwd_req),
      .rdp_queue_fwd_ready_i  (fwd_ready_i),
      .queue_rdp_poison_valid_o(queue_rdp_poison_valid),
      .queue_rdp_poison_host_o(queue_rdp_poison_host),
      .queue_rdp_poison_tag_o (),
      .rdp_queue_poison_ready_i(poison_ready_i),
      .queue_rdp_failed_o     (queue_rdp_failed),
      .queue_wrp_merge_req_o  (queue_wrp_merge_req),
      .wrp_queue_merge_ready_i(merge_ready_i),
      .queue_arb_release_o    (queue_arb_release)
  );

  mch_queues_conserve_props #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_props (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .arb_queue_insert_i     (arb_queue_insert),
      .sched_queue_issue_i    (sched_queue_issue),
      .phy_queue_retire_i     (phy_queue_retire),
      .rdp_queue_fwd_done_i   (rdp_queue_fwd_done),
      .wrp_queue_merge_done_i (wrp_queue_merge_done),
      .rdp_queue_fwd_ready_i  (fwd_ready_i),
      .wrp_queue_merge_ready_i(merge_ready_i),
      .queue_sched_rd_cand_o  (queue_sched_rd_cand),
      .queue_sched_wr_cand_o  (queue_sched_wr_cand),
      .queue_sched_mrd_cand_o (queue_sched_mrd_cand),
      .queue_sched_rd_count_o (queue_sched_rd_count),
      .queue_sched_wr_count_o (queue_sched_wr_count),
      .queue_wrp_alloc_o      (queue_wrp_alloc),
      .queue_rdp_fwd_req_o    (queue_rdp_fwd_req),
      .queue_wrp_merge_req_o  (queue_wrp_merge_req),
      .queue_arb_release_o    (queue_arb_release),
      .scrub_queue_insert_valid_i     (scrub_insert_valid_i),
      .scrub_queue_insert_line_i      (scrub_insert_line_i),
      .queue_scrub_insert_ready_o     (queue_scrub_insert_ready),
      .scrub_queue_result_valid_i     (scrub_result_valid_i),
      .scrub_queue_result_write_back_i(scrub_result_write_back_i),
      .queue_scrub_done_valid_o       (queue_scrub_done_valid),
      .phy_queue_failed_i     (failed_i),
      .queue_rdp_failed_o     (queue_rdp_failed),
      .queue_rdp_poison_valid_o(queue_rdp_poison_valid),
      .queue_rdp_poison_host_o(queue_rdp_poison_host),
      .rdp_queue_poison_ready_i(poison_ready_i),
      .scrub_cancelled        (u_queues.u_write_queue.scrub_cancelled_q),
      .settle_count           (u_queues.settle_count_q),
      .read_settled           (u_queues.u_read_queue.failed_settled_q),
      .read_linked            (u_queues.u_read_queue.linked_q),
      .read_unlink_entry      (u_queues.u_read_queue.unlink_grant),
      .unlink                 (u_queues.u_read_queue.unlink_q),
      .read_poison_entry      (u_queues.u_read_queue.poison_grant),
      .write_drop_entry       (u_queues.u_write_queue.drop_grant),
      .read_hit               (u_queues.wq_rq_hit),
      .read_hit_index         (u_queues.wq_rq_hit_index),
      .read_insert_entry      (u_queues.u_read_queue.insert_onehot),
      .read_release_entry     (u_queues.u_read_queue.release_grant),
      .read_free              (u_queues.u_read_queue.free),
      .write_insert_entry     (u_queues.u_write_queue.insert_onehot),
      .write_release_entry    (u_queues.u_write_queue.release_grant),
      .write_valid            (u_queues.u_write_queue.valid),
      .write_before_failure   (u_queues.u_write_queue.before_failure_q),
      .read_state             (u_queues.u_read_queue.state_q),
      .read_ready             (u_queues.u_read_queue.ready_q),
      .read_age_valid         (u_queues.u_read_queue.u_age.valid_q),
      .read_unlink_pick       (u_queues.u_read_queue.u_unlink_pick.oldest_q),
      .read_poison_pick       (u_queues.u_read_queue.u_poison_pick.oldest_q),
      .read_older             (queue_sched_rd_older),
      .read_host              (u_queues.u_read_queue.host_q),
      .read_source            (u_queues.u_read_queue.source_q),
      .write_state            (u_queues.u_write_queue.state_q),
      .write_merge            (u_queues.u_write_queue.merge_q),
      .write_tail             (u_queues.u_write_queue.tail_q),
      .write_ready            (u_queues.u_write_queue.wr_ready_q),
      .merge_read_ready       (u_queues.u_write_queue.mrd_ready_q),
      .write_host             (u_queues.u_write_queue.host_q),
      .write_source           (u_queues.u_write_queue.predecessor_q),
      .write_needed_count     (u_queues.u_write_queue.count_q),
      .write_addr             (u_queues.u_write_queue.addr_q)
  );

endmodule
