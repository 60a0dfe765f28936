// Queues lose, duplicate and release early nothing, and show only entries
// that wait for their command as ready
module mch_queues_conserve_props
  import mch_pkg::*;
#(
    parameter  int QUEUE_DEPTH = 4,
    localparam int INDEX_W     = $clog2(QUEUE_DEPTH),
    localparam int COUNT_W     = QIDX_W + 1,
    localparam int SETTLE_W    = 4
) (
    input logic clk,
    input logic rst_n,

    // Ports of the queues
    input mch_insert_t                       arb_queue_insert_i,
    input mch_col_issue_t                    sched_queue_issue_i,
    input mch_retire_t                       phy_queue_retire_i,
    input mch_fwd_done_t                     rdp_queue_fwd_done_i,
    input mch_merge_done_t                   wrp_queue_merge_done_i,
    input logic                              rdp_queue_fwd_ready_i,
    input logic                              wrp_queue_merge_ready_i,
    input mch_sched_cand_t [QUEUE_DEPTH-1:0] queue_sched_rd_cand_o,
    input mch_sched_cand_t [QUEUE_DEPTH-1:0] queue_sched_wr_cand_o,
    input mch_sched_cand_t [QUEUE_DEPTH-1:0] queue_sched_mrd_cand_o,
    input logic            [    COUNT_W-1:0] queue_sched_rd_count_o,
    input logic            [    COUNT_W-1:0] queue_sched_wr_count_o,
    input mch_wbuf_idx_t                     queue_wrp_alloc_o,
    input mch_fwd_req_t                      queue_rdp_fwd_req_o,
    input mch_merge_req_t                    queue_wrp_merge_req_o,
    input mch_release_t                      queue_arb_release_o,
    input logic                              scrub_queue_insert_valid_i,
    input logic                              scrub_queue_insert_line_i,
    input logic                              queue_scrub_insert_ready_o,
    input logic                              scrub_queue_result_valid_i,
    input logic                              scrub_queue_result_write_back_i,
    input logic                              queue_scrub_done_valid_o,
    input logic                              phy_queue_failed_i,
    input logic                              queue_rdp_failed_o,
    input logic                              queue_rdp_poison_valid_o,
    input logic                 [HOST_W-1:0] queue_rdp_poison_host_o,
    input logic                              rdp_queue_poison_ready_i,
    input logic                              scrub_cancelled,
    input logic                 [SETTLE_W-1:0] settle_count,
    input logic                              read_settled,
    input logic                 [QUEUE_DEPTH-1:0] read_linked,
    input logic                 [QUEUE_DEPTH-1:0] read_unlink_entry,
    input mch_wbuf_idx_t                     unlink,
    input logic                 [QUEUE_DEPTH-1:0] read_poison_entry,
    input logic                 [QUEUE_DEPTH-1:0] write_drop_entry,

    // Entry choices and states inside the queues
    input logic                   read_hit,
    input logic [     QIDX_W-1:0] read_hit_index,
    input logic [QUEUE_DEPTH-1:0] read_insert_entry,
    input logic [QUEUE_DEPTH-1:0] read_release_entry,
    input logic [QUEUE_DEPTH-1:0] read_free,
    input logic [QUEUE_DEPTH-1:0] write_insert_entry,
    input logic [QUEUE_DEPTH-1:0] write_release_entry,
    input logic [QUEUE_DEPTH-1:0] write_valid,
    input logic [QUEUE_DEPTH-1:0] write_before_failure,

    // Queue state, for the induction
    input logic           [QUEUE_DEPTH-1:0][2:0] read_state,
    input logic           [QUEUE_DEPTH-1:0]      read_ready,
    input logic           [QUEUE_DEPTH-1:0]      read_age_valid,
    input logic           [QUEUE_DEPTH-1:0]      read_unlink_pick,
    input logic           [QUEUE_DEPTH-1:0]      read_poison_pick,
    input logic           [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] read_older,
    input logic           [     HOST_W-1:0]      read_host         [QUEUE_DEPTH],
    input logic           [     QIDX_W-1:0]      read_source       [QUEUE_DEPTH],
    input logic           [QUEUE_DEPTH-1:0][1:0] write_state,
    input logic           [QUEUE_DEPTH-1:0][2:0] write_merge,
    input logic           [QUEUE_DEPTH-1:0]      write_tail,
    input logic           [QUEUE_DEPTH-1:0]      write_ready,
    input logic           [QUEUE_DEPTH-1:0]      merge_read_ready,
    input logic           [     HOST_W-1:0]      write_host        [QUEUE_DEPTH],
    input logic           [     QIDX_W-1:0]      write_source      [QUEUE_DEPTH],
    input logic           [    COUNT_W-1:0]      write_needed_count[QUEUE_DEPTH],
    input mch_dram_addr_t                        write_addr        [QUEUE_DEPTH]
);

  localparam int SCRUB = QUEUE_DEPTH - 1;
  localparam int HOSTS = 2;

  // The solver starts from any state, so the first cycle is held in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // Failed subchannel
  // The queues act on a failure eight cycles after it, and the failure lasts
  // until reset.
  localparam logic [SETTLE_W-1:0] SETTLE_CYCLES = SETTLE_W'(8);

  logic                failed_previous_q;
  logic [SETTLE_W-1:0] failed_cycles_q;
  logic                settled;
  logic                settled_previous_q;
  logic                settled_twice_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_previous_q  <= 1'b0;
      failed_cycles_q    <= '0;
      settled_previous_q <= 1'b0;
      settled_twice_q    <= 1'b0;
    end else begin
      failed_previous_q  <= phy_queue_failed_i;
      settled_previous_q <= settled;
      settled_twice_q    <= settled_previous_q;
      if (phy_queue_failed_i && !settled) begin
        failed_cycles_q <= failed_cycles_q + SETTLE_W'(1);
      end
    end
  end

  assign settled = (failed_cycles_q == SETTLE_CYCLES);

  failed_held :
  assume property (@(posedge clk) disable iff (!rst_n) !failed_previous_q || phy_queue_failed_i);

  // Environment: nothing retires once the subchannel has failed, because the
  // window stops in the cycle after the deciding alert
  nothing_retires_when_failed :
  assume property (@(posedge clk) disable iff (!rst_n)
    !(phy_queue_failed_i && phy_queue_retire_i.valid));

  settled_after_eight :
  assert property (@(posedge clk) disable iff (!rst_n)
    (queue_rdp_failed_o == settled) && (settle_count == failed_cycles_q)
    && ((failed_cycles_q == '0) || failed_previous_q) && (failed_cycles_q <= SETTLE_CYCLES)
    && (!settled_previous_q || settled) && (read_settled == settled_previous_q));

  // Events
  logic               read_insert;
  logic               write_insert;
  logic [INDEX_W-1:0] hit_index;
  logic [INDEX_W-1:0] issue_index;
  logic [INDEX_W-1:0] retire_index;
  logic [INDEX_W-1:0] fwd_rq_index;
  logic [INDEX_W-1:0] fwd_wq_index;
  logic [INDEX_W-1:0] merge_dst_index;
  logic [INDEX_W-1:0] merge_src_index;
  logic               fwd_accepted;
  logic               merge_accepted;

  assign read_insert = arb_queue_insert_i.valid && !arb_queue_insert_i.is_write;
  assign write_insert = arb_queue_insert_i.valid && arb_queue_insert_i.is_write;
  assign hit_index = read_hit_index[INDEX_W-1:0];
  assign issue_index = sched_queue_issue_i.index[INDEX_W-1:0];
  assign retire_index = phy_queue_retire_i.index[INDEX_W-1:0];
  assign fwd_rq_index = rdp_queue_fwd_done_i.rq_index[INDEX_W-1:0];
  assign fwd_wq_index = rdp_queue_fwd_done_i.wq_index[INDEX_W-1:0];
  assign merge_dst_index = wrp_queue_merge_done_i.dst_index[INDEX_W-1:0];
  assign merge_src_index = wrp_queue_merge_done_i.src_index[INDEX_W-1:0];
  assign fwd_accepted = queue_rdp_fwd_req_o.valid && rdp_queue_fwd_ready_i;

  function automatic logic at_most_one(logic [QUEUE_DEPTH-1:0] bits);
    return (bits & (bits - QUEUE_DEPTH'(1))) == '0;
  endfunction
  assign merge_accepted = queue_wrp_merge_req_o.valid && wrp_queue_merge_ready_i;

  // Reference read entries
  logic [QUEUE_DEPTH-1:0]              rd_valid_q;
  logic [QUEUE_DEPTH-1:0]              rd_host_q;
  logic [QUEUE_DEPTH-1:0]              rd_forward_q;
  logic [QUEUE_DEPTH-1:0][INDEX_W-1:0] rd_source_q;
  logic [QUEUE_DEPTH-1:0]              rd_issued_q;
  logic [QUEUE_DEPTH-1:0]              rd_fwd_sent_q;
  logic [QUEUE_DEPTH-1:0]              rd_served_q;
  logic [QUEUE_DEPTH-1:0]              rd_poison_q;
  logic [QUEUE_DEPTH-1:0]              rd_unlinked_q;
  logic [QUEUE_DEPTH-1:0]              poison_taken;

  // A failed subchannel answers POISON for every read whose forward was not
  // accepted and whose RD has not been driven. A read that was forwarding
  // from a write entry first gives up its count there (unlink). The return
  // slot of a driven RD answers for it.
  assign poison_taken = read_poison_entry
                        & {QUEUE_DEPTH{!queue_rdp_poison_valid_o || rdp_queue_poison_ready_i}};

  for (genvar k = 0; k < QUEUE_DEPTH; k++) begin : g_read
    logic issued_here;
    logic retired_here;
    logic fwd_sent_here;
    logic fwd_done_here;
    logic fwd_held_here;
    logic settle_poison_here;
    logic settle_served_here;

    assign issued_here = sched_queue_issue_i.valid && (sched_queue_issue_i.src == SRC_RQ)
                         && (issue_index == INDEX_W'(k));
    assign retired_here = phy_queue_retire_i.valid && (phy_queue_retire_i.src == SRC_RQ)
                          && (retire_index == INDEX_W'(k));
    assign fwd_sent_here = fwd_accepted && (queue_rdp_fwd_req_o.rq_index == QIDX_W'(k));
    assign fwd_done_here = rdp_queue_fwd_done_i.valid && (fwd_rq_index == INDEX_W'(k));
    assign fwd_held_here = queue_rdp_fwd_req_o.valid && (queue_rdp_fwd_req_o.rq_index == QIDX_W'(k));
    assign settle_served_here = settled && rd_valid_q[k] && !rd_served_q[k] && rd_issued_q[k];
    assign settle_poison_here = settled && rd_valid_q[k] && !rd_served_q[k] && !rd_poison_q[k]
                                && !rd_issued_q[k]
                                && !(rd_forward_q[k]
                                     && (rd_fwd_sent_q[k] || (fwd_held_here && !settled_previous_q)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_valid_q[k]    <= 1'b0;
        rd_host_q[k]     <= 1'b0;
        rd_forward_q[k]  <= 1'b0;
        rd_source_q[k]   <= '0;
        rd_issued_q[k]   <= 1'b0;
        rd_fwd_sent_q[k] <= 1'b0;
        rd_served_q[k]   <= 1'b0;
        rd_poison_q[k]   <= 1'b0;
        rd_unlinked_q[k] <= 1'b0;
      end else if (read_insert_entry[k]) begin
        rd_valid_q[k]    <= 1'b1;
        rd_host_q[k]     <= arb_queue_insert_i.host[0];
        rd_forward_q[k]  <= read_hit;
        rd_source_q[k]   <= hit_index;
        rd_issued_q[k]   <= 1'b0;
        rd_fwd_sent_q[k] <= 1'b0;
        rd_served_q[k]   <= 1'b0;
        rd_poison_q[k]   <= phy_queue_failed_i;
        rd_unlinked_q[k] <= 1'b0;
      end else if (read_release_entry[k]) begin
        rd_valid_q[k]    <= 1'b0;
        rd_forward_q[k]  <= 1'b0;
        rd_issued_q[k]   <= 1'b0;
        rd_fwd_sent_q[k] <= 1'b0;
        rd_served_q[k]   <= 1'b0;
        rd_poison_q[k]   <= 1'b0;
        rd_unlinked_q[k] <= 1'b0;
      end else begin
        if (issued_here || retired_here || settle_served_here) begin
          rd_issued_q[k] <= issued_here;
        end
        if (fwd_sent_here || fwd_done_here) begin
          rd_fwd_sent_q[k] <= fwd_sent_here;
        end
        if (retired_here || fwd_done_here || poison_taken[k] || settle_served_here) begin
          rd_served_q[k] <= 1'b1;
        end
        if (settle_poison_here) begin
          rd_poison_q[k] <= 1'b1;
        end
        if (read_unlink_entry[k]) begin
          rd_unlinked_q[k] <= 1'b1;
        end
      end
    end
  end

  // Reference write entries
  logic [QUEUE_DEPTH-1:0]              wr_valid_q;
  logic [QUEUE_DEPTH-1:0]              wr_host_q;
  logic [QUEUE_DEPTH-1:0]              wr_partial_q;
  logic [QUEUE_DEPTH-1:0]              wr_from_buffer_q;
  logic [QUEUE_DEPTH-1:0][INDEX_W-1:0] wr_source_q;
  logic [QUEUE_DEPTH-1:0]              wr_merge_sent_q;
  logic [QUEUE_DEPTH-1:0]              wr_mrd_issued_q;
  logic [QUEUE_DEPTH-1:0]              wr_mrd_retired_q;
  logic [QUEUE_DEPTH-1:0]              wr_merged_q;
  logic [QUEUE_DEPTH-1:0]              wr_issued_q;
  logic [QUEUE_DEPTH-1:0]              wr_retired_q;
  logic [QUEUE_DEPTH-1:0]              wr_line_q;
  // A write inserted from F on, which leaves its entry in the next cycle
  // without a release because the arbiter returns it at the insert
  logic [QUEUE_DEPTH-1:0]              wr_late_q;
  // A merge dropped while its RD was out, whose line may still come
  logic [QUEUE_DEPTH-1:0]              wr_owed_q;

  // Scrub events. The scrub entry is modelled as a partial write whose DRAM
  // read result comes from the scrubber instead of the write path. A result
  // without write-back, or for a scrub that a host write cancelled, frees
  // the entry. The queue's own cancel flag is taken as given.
  logic scrub_accepted;
  logic scrub_dropped;
  logic scrub_inserted;
  logic scrub_written_back;
  logic scrub_freed;

  assign scrub_accepted = scrub_queue_insert_valid_i && queue_scrub_insert_ready_o;
  assign scrub_dropped = scrub_accepted && read_hit;
  assign scrub_inserted = scrub_accepted && !read_hit;
  assign scrub_written_back = scrub_queue_result_valid_i && scrub_queue_result_write_back_i
                              && !scrub_cancelled;
  // A failed subchannel also ends a scrub whose RD has not been driven, or
  // whose WR has been driven but has not retired
  logic scrub_abandoned;

  assign scrub_abandoned = settled && wr_valid_q[SCRUB] && !wr_retired_q[SCRUB]
                           && (wr_issued_q[SCRUB] || !(wr_mrd_issued_q[SCRUB] || wr_mrd_retired_q[SCRUB]));
  assign scrub_freed = (scrub_queue_result_valid_i && !scrub_written_back)
                       || wr_retired_q[SCRUB] || scrub_abandoned;

  for (genvar k = 0; k < QUEUE_DEPTH; k++) begin : g_write
    logic wr_issued_here;
    logic wr_retired_here;
    logic mrd_issued_here;
    logic mrd_retired_here;
    logic merge_sent_here;
    logic merge_done_here;

    assign wr_issued_here = sched_queue_issue_i.valid && (sched_queue_issue_i.src == SRC_WQ_WR)
                            && (issue_index == INDEX_W'(k));
    assign wr_retired_here = phy_queue_retire_i.valid && (phy_queue_retire_i.src == SRC_WQ_WR)
                             && (retire_index == INDEX_W'(k));
    assign mrd_issued_here = sched_queue_issue_i.valid && (sched_queue_issue_i.src == SRC_WQ_MRD)
                             && (issue_index == INDEX_W'(k));
    assign mrd_retired_here = phy_queue_retire_i.valid && (phy_queue_retire_i.src == SRC_WQ_MRD)
                              && (retire_index == INDEX_W'(k));
    assign merge_sent_here = merge_accepted && (queue_wrp_merge_req_o.dst_index == QIDX_W'(k));
    assign merge_done_here = wrp_queue_merge_done_i.valid && (merge_dst_index == INDEX_W'(k))
        && (wrp_queue_merge_done_i.src_is_buffer || !wr_owed_q[k]);

    logic scrub_written_back_here;

    assign scrub_written_back_here = (k == SCRUB) && scrub_written_back;

    logic insert_here;
    logic release_here;

    if (k == SCRUB) begin : g_scrub
      assign insert_here  = scrub_inserted;
      assign release_here = scrub_freed;
    end else begin : g_host
      assign insert_here  = write_insert_entry[k];
      assign release_here = write_release_entry[k] || wr_late_q[k];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_late_q[k] <= 1'b0;
        wr_owed_q[k] <= 1'b0;
      end else begin
        wr_late_q[k] <= (k != SCRUB) && insert_here && phy_queue_failed_i;
        if (wrp_queue_merge_done_i.valid && !wrp_queue_merge_done_i.src_is_buffer
            && (merge_dst_index == INDEX_W'(k))) begin
          wr_owed_q[k] <= 1'b0;
        end else if (write_drop_entry[k] && (wr_mrd_issued_q[k] || wr_mrd_retired_q[k])) begin
          wr_owed_q[k] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_valid_q[k]       <= 1'b0;
        wr_host_q[k]        <= 1'b0;
        wr_partial_q[k]     <= 1'b0;
        wr_from_buffer_q[k] <= 1'b0;
        wr_source_q[k]      <= '0;
        wr_merge_sent_q[k]  <= 1'b0;
        wr_mrd_issued_q[k]  <= 1'b0;
        wr_mrd_retired_q[k] <= 1'b0;
        wr_merged_q[k]      <= 1'b0;
        wr_issued_q[k]      <= 1'b0;
        wr_retired_q[k]     <= 1'b0;
        wr_line_q[k]        <= 1'b0;
      end else if (insert_here) begin
        wr_valid_q[k]       <= 1'b1;
        wr_host_q[k]        <= (k == SCRUB) ? 1'b0 : arb_queue_insert_i.host[0];
        wr_partial_q[k]     <= (k == SCRUB) || arb_queue_insert_i.partial;
        wr_from_buffer_q[k] <= (k != SCRUB) && arb_queue_insert_i.partial && read_hit;
        wr_source_q[k]      <= hit_index;
        wr_merge_sent_q[k]  <= 1'b0;
        wr_mrd_issued_q[k]  <= 1'b0;
        wr_mrd_retired_q[k] <= 1'b0;
        wr_merged_q[k]      <= (k != SCRUB) && (!arb_queue_insert_i.partial || phy_queue_failed_i);
        wr_issued_q[k]      <= 1'b0;
        wr_retired_q[k]     <= 1'b0;
        wr_line_q[k]        <= (k == SCRUB) ? scrub_queue_insert_line_i
                                            : arb_queue_insert_i.dram.col[0];
      end else if (release_here) begin
        wr_valid_q[k]       <= 1'b0;
        wr_partial_q[k]     <= 1'b0;
        wr_from_buffer_q[k] <= 1'b0;
        wr_merge_sent_q[k]  <= 1'b0;
        wr_mrd_issued_q[k]  <= 1'b0;
        wr_mrd_retired_q[k] <= 1'b0;
        wr_merged_q[k]      <= 1'b0;
        wr_issued_q[k]      <= 1'b0;
        wr_retired_q[k]     <= 1'b0;
      end else begin
        if (merge_sent_here || (merge_done_here && wrp_queue_merge_done_i.src_is_buffer)) begin
          wr_merge_sent_q[k] <= merge_sent_here;
        end
        if (mrd_issued_here || mrd_retired_here || write_drop_entry[k]
            || (merge_done_here && !wrp_queue_merge_done_i.src_is_buffer) || scrub_written_back_here) begin
          wr_mrd_issued_q[k] <= mrd_issued_here;
        end
        if (mrd_retired_here || (merge_done_here && !wrp_queue_merge_done_i.src_is_buffer)
            || scrub_written_back_here || write_drop_entry[k]) begin
          wr_mrd_retired_q[k] <= mrd_retired_here;
        end
        if (merge_done_here || scrub_written_back_here || write_drop_entry[k]) begin
          wr_merged_q[k] <= 1'b1;
        end
        if (wr_issued_here || wr_retired_here) begin
          wr_issued_q[k] <= wr_issued_here;
        end
        if (wr_retired_here) begin
          wr_retired_q[k] <= 1'b1;
        end
      end
    end
  end

  // Reads and merges that still count on a write entry. A read gives up its
  // count one cycle after it is unlinked.
  logic [QUEUE_DEPTH-1:0] rd_counted;
  logic [QUEUE_DEPTH-1:0] rd_needed;
  logic [QUEUE_DEPTH-1:0] wr_needed;
  logic                   unlink_pending_q;
  logic [    INDEX_W-1:0] unlink_source_q;

  assign rd_counted = rd_valid_q & rd_forward_q & ~rd_served_q & ~rd_unlinked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unlink_pending_q <= 1'b0;
      unlink_source_q  <= '0;
    end else begin
      unlink_pending_q <= |read_unlink_entry;
      for (int r = 0; r < QUEUE_DEPTH; r++) begin
        if (read_unlink_entry[r]) begin
          unlink_source_q <= rd_source_q[r];
        end
      end
    end
  end

  always_comb begin
    rd_needed = '0;
    for (int r = 0; r < QUEUE_DEPTH; r++) begin
      if (rd_counted[r]) begin
        rd_needed[rd_source_q[r]] = 1'b1;
      end
    end
    if (unlink_pending_q) begin
      rd_needed[unlink_source_q] = 1'b1;
    end
    wr_needed = rd_needed;
    for (int w = 0; w < QUEUE_DEPTH; w++) begin
      if (wr_valid_q[w] && wr_from_buffer_q[w] && !wr_merged_q[w]) begin
        wr_needed[wr_source_q[w]] = 1'b1;
      end
    end
  end

  // Entries held as the arbiter counts them, from inserts and port releases
  logic [  HOSTS-1:0][COUNT_W-1:0] rd_held_q;
  logic [  HOSTS-1:0][COUNT_W-1:0] wr_held_q;
  logic [COUNT_W-1:0]              rd_held_total;
  logic [COUNT_W-1:0]              wr_held_total;

  for (genvar h = 0; h < HOSTS; h++) begin : g_held
    logic rd_taken;
    logic rd_returned;
    logic wr_taken;
    logic wr_returned;

    assign rd_taken = read_insert && (arb_queue_insert_i.host == HOST_W'(h));
    assign rd_returned = queue_arb_release_o.rd_valid && (queue_arb_release_o.rd_host == HOST_W'(h));
    assign wr_taken = write_insert && !phy_queue_failed_i && (arb_queue_insert_i.host == HOST_W'(h));
    assign wr_returned = queue_arb_release_o.wr_valid && (queue_arb_release_o.wr_host == HOST_W'(h));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_held_q[h] <= '0;
        wr_held_q[h] <= '0;
      end else begin
        rd_held_q[h] <= rd_held_q[h] + COUNT_W'(rd_taken) - COUNT_W'(rd_returned);
        wr_held_q[h] <= wr_held_q[h] + COUNT_W'(wr_taken) - COUNT_W'(wr_returned);
      end
    end

    release_of_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!rd_returned || (rd_held_q[h] != '0)) && (!wr_returned || (wr_held_q[h] != '0)));
  end

  assign rd_held_total = rd_held_q[0] + rd_held_q[1];
  assign wr_held_total = wr_held_q[0] + wr_held_q[1];

  // Releases reported one cycle after the entry is freed
  logic rd_release_q;
  logic rd_release_host_q;
  logic wr_release_q;
  logic wr_release_host_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_release_q      <= 1'b0;
      rd_release_host_q <= 1'b0;
      wr_release_q      <= 1'b0;
      wr_release_host_q <= 1'b0;
    end else begin
      rd_release_q      <= |read_release_entry;
      rd_release_host_q <= |(read_release_entry & rd_host_q);
      wr_release_q      <= |write_release_entry;
      wr_release_host_q <= |(write_release_entry & wr_host_q);
    end
  end

  // Environment: the arbiter inserts only into room it has counted, the
  // scheduler issues only ready entries, and the PHY, read path and write
  // path answer only for commands, forwards and merges they were given
  insert_into_room :
  assume property (@(posedge clk) disable iff (!rst_n)
    (!read_insert || (rd_held_total < COUNT_W'(QUEUE_DEPTH)))
    && (!write_insert || (wr_held_total + COUNT_W'($countones(wr_valid_q & wr_late_q))
                          < COUNT_W'(QUEUE_DEPTH - 1))));

  issue_of_ready :
  assume property (@(posedge clk) disable iff (!rst_n)
    !sched_queue_issue_i.valid
    || ((sched_queue_issue_i.src == SRC_RQ) && queue_sched_rd_cand_o[issue_index].ready)
    || ((sched_queue_issue_i.src == SRC_WQ_WR) && queue_sched_wr_cand_o[issue_index].ready)
    || ((sched_queue_issue_i.src == SRC_WQ_MRD) && queue_sched_mrd_cand_o[issue_index].ready));

  retire_of_issued :
  assume property (@(posedge clk) disable iff (!rst_n)
    !phy_queue_retire_i.valid
    || ((phy_queue_retire_i.src == SRC_RQ) && rd_issued_q[retire_index])
    || ((phy_queue_retire_i.src == SRC_WQ_WR) && wr_issued_q[retire_index])
    || ((phy_queue_retire_i.src == SRC_WQ_MRD) && wr_mrd_issued_q[retire_index]));

  forward_done_of_sent :
  assume property (@(posedge clk) disable iff (!rst_n)
    !rdp_queue_fwd_done_i.valid
    || (rd_fwd_sent_q[fwd_rq_index] && (rd_source_q[fwd_rq_index] == fwd_wq_index)));

  // The read return may still accept a forward in the settle cycle, and none
  // after it
  forward_accepted_before_settle :
  assume property (@(posedge clk) disable iff (!rst_n)
    !(settled_previous_q && rdp_queue_fwd_ready_i));

  // Once the failure has settled, the read return answers a merge RD or
  // scrub RD that was driven but did not retire with a poisoned line
  merge_done_of_sent :
  assume property (@(posedge clk) disable iff (!rst_n)
    !wrp_queue_merge_done_i.valid
    || (wrp_queue_merge_done_i.src_is_buffer ?
          (wr_merge_sent_q[merge_dst_index] && (wr_source_q[merge_dst_index] == merge_src_index)) :
          (wr_mrd_retired_q[merge_dst_index] || (settled && wr_mrd_issued_q[merge_dst_index])
           || wr_owed_q[merge_dst_index])));

  merge_done_not_scrub :
  assume property (@(posedge clk) disable iff (!rst_n)
    !wrp_queue_merge_done_i.valid || (merge_dst_index != INDEX_W'(SCRUB)));

  scrub_result_of_retired :
  assume property (@(posedge clk) disable iff (!rst_n)
    !scrub_queue_result_valid_i || wr_mrd_retired_q[SCRUB] || (settled && wr_mrd_issued_q[SCRUB]));

  // Nothing lost: every insert takes a free entry, which stays held until it
  // is released
  read_insert_into_free :
  assert property (@(posedge clk) disable iff (!rst_n) read_insert ? ((read_insert_entry != '0) && at_most_one(
      read_insert_entry
  ) && ((read_insert_entry & rd_valid_q) == '0)) : (read_insert_entry == '0));

  write_insert_into_free :
  assert property (@(posedge clk) disable iff (!rst_n) write_insert ? ((write_insert_entry != '0) && at_most_one(
      write_insert_entry
  ) && ((write_insert_entry & wr_valid_q) == '0) && !write_insert_entry[SCRUB] &&
      queue_wrp_alloc_o.valid && write_insert_entry[queue_wrp_alloc_o.index[INDEX_W-1:0]]) :
      ((write_insert_entry & ~(QUEUE_DEPTH'(1) << SCRUB)) == '0));

  // The scrubber gets the scrub entry only while it is free and no host
  // request is inserted, and every scrub reports its done once
  logic scrub_done_expected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_done_expected_q <= 1'b0;
    end else begin
      scrub_done_expected_q <= scrub_dropped || scrub_freed;
    end
  end

  scrub_insert_into_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    (queue_scrub_insert_ready_o
     == (!arb_queue_insert_i.valid && !wr_valid_q[SCRUB] && !phy_queue_failed_i))
    && (write_insert_entry[SCRUB] == scrub_inserted) && !write_tail[SCRUB]);

  scrub_freed_when_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    !scrub_freed || (wr_valid_q[SCRUB] && (wr_retired_q[SCRUB] || scrub_abandoned
                                           || ((wr_mrd_retired_q[SCRUB] || (settled && wr_mrd_issued_q[SCRUB]))
                                               && !wr_merged_q[SCRUB]))));

  scrub_done_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_scrub_done_valid_o == scrub_done_expected_q);

  read_entries_held :
  assert property (@(posedge clk) disable iff (!rst_n) ~read_free == rd_valid_q);

  write_entries_held :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid == wr_valid_q);

  counts_match :
  assert property (@(posedge clk) disable iff (!rst_n)
    (queue_sched_rd_count_o == COUNT_W'($countones(
      rd_valid_q
  ))) && (queue_sched_wr_count_o == COUNT_W'($countones(
      wr_valid_q
  ))));

  // Held entries and the arbiter's view agree once a release has been reported
  held_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rd_held_total == queue_sched_rd_count_o + COUNT_W'(queue_arb_release_o.rd_valid))
    && (wr_held_total + COUNT_W'(wr_valid_q[SCRUB]) + COUNT_W'($countones(wr_valid_q & wr_late_q))
        == queue_sched_wr_count_o + COUNT_W'(queue_arb_release_o.wr_valid)));

  for (genvar h = 0; h < HOSTS; h++) begin : g_host_held
    logic [QUEUE_DEPTH-1:0] rd_of_host;
    logic [QUEUE_DEPTH-1:0] wr_of_host;

    assign rd_of_host = rd_valid_q & (h == 0 ? ~rd_host_q : rd_host_q);
    assign wr_of_host = wr_valid_q & (h == 0 ? ~wr_host_q : wr_host_q) & ~wr_late_q
                        & ~(QUEUE_DEPTH'(1) << SCRUB);

    host_held_conserved :
    assert property (@(posedge clk) disable iff (!rst_n) (rd_held_q[h] == COUNT_W'($countones(
        rd_of_host
    )) + COUNT_W'(queue_arb_release_o.rd_valid && (queue_arb_release_o.rd_host == HOST_W'(h)))) &&
        (wr_held_q[h] == COUNT_W'($countones(
        wr_of_host
    )) + COUNT_W'(queue_arb_release_o.wr_valid && (queue_arb_release_o.wr_host == HOST_W'(h)))));
  end

  // Nothing duplicated or released early
  read_release_when_served :
  assert property (@(posedge clk) disable iff (!rst_n) at_most_one(
      read_release_entry
  ) && ((read_release_entry & ~(rd_valid_q & rd_served_q)) == '0));

  // Once the failure has settled, a write whose WR did not retire is released
  // with full data, so that no merge is still writing its buffer line
  write_release_when_retired :
  assert property (@(posedge clk) disable iff (!rst_n) at_most_one(
      write_release_entry
  ) && ((write_release_entry & ~(wr_valid_q & (wr_retired_q | ({QUEUE_DEPTH{settled}} & wr_merged_q))
                                 & ~wr_needed & ~wr_late_q)) == '0));

  // Failed subchannel: POISON answers, unlinks and dropped merges
  logic               poison_answer_q;
  logic               poison_host_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_answer_q <= 1'b0;
      poison_host_q   <= 1'b0;
    end else begin
      poison_answer_q <= (|poison_taken) || (poison_answer_q && !rdp_queue_poison_ready_i);
      if (|poison_taken) begin
        poison_host_q <= |(poison_taken & rd_host_q);
      end
    end
  end

  read_poison_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) at_most_one(
      read_poison_entry
  ) && ((read_poison_entry & ~(rd_valid_q & rd_poison_q & ~rd_served_q & ~rd_counted)) == '0));

  poison_answer_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
    (queue_rdp_poison_valid_o == poison_answer_q)
    && (!poison_answer_q || (queue_rdp_poison_host_o == HOST_W'(poison_host_q))));

  read_unlink_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) at_most_one(
      read_unlink_entry
  ) && ((read_unlink_entry & ~(rd_counted & rd_poison_q)) == '0));

  unlink_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
    (unlink.valid == unlink_pending_q) && (!unlink_pending_q || settled)
    && (!unlink_pending_q || (unlink.index == QIDX_W'(unlink_source_q))));

  for (genvar k = 0; k < QUEUE_DEPTH; k++) begin : g_drop
    logic merge_held_here;

    assign merge_held_here = queue_wrp_merge_req_o.valid
                             && (queue_wrp_merge_req_o.dst_index == QIDX_W'(k));

    write_drop_when_unneeded :
    assert property (@(posedge clk) disable iff (!rst_n)
      !write_drop_entry[k]
      || (settled && (k != SCRUB) && wr_valid_q[k] && !wr_merged_q[k] && !wr_merge_sent_q[k]
          && !merge_held_here && !rd_needed[k]));
  end

  release_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
    (queue_arb_release_o.rd_valid == rd_release_q)
    && (!rd_release_q || (queue_arb_release_o.rd_host == HOST_W'(rd_release_host_q)))
    && (queue_arb_release_o.wr_valid == wr_release_q)
    && (!wr_release_q || (queue_arb_release_o.wr_host == HOST_W'(wr_release_host_q))));

  // Ready only for entries that wait for that command
  for (genvar k = 0; k < QUEUE_DEPTH; k++) begin : g_ready
    read_ready_waits :
    assert property (@(posedge clk) disable iff (!rst_n)
      !queue_sched_rd_cand_o[k].ready
      || (rd_valid_q[k] && !rd_forward_q[k] && !rd_issued_q[k] && !rd_served_q[k]
          && !rd_poison_q[k]));

    write_ready_waits :
    assert property (@(posedge clk) disable iff (!rst_n)
      !queue_sched_wr_cand_o[k].ready
      || (wr_valid_q[k] && wr_merged_q[k] && !wr_issued_q[k] && !wr_retired_q[k]));

    merge_read_ready_waits :
    assert property (@(posedge clk) disable iff (!rst_n)
      !queue_sched_mrd_cand_o[k].ready
      || (wr_valid_q[k] && wr_partial_q[k] && !wr_from_buffer_q[k] && !wr_merged_q[k]
          && !wr_mrd_issued_q[k] && !wr_mrd_retired_q[k]));
  end

  // Once shown, ready holds until the command issues or the subchannel fails
  logic [QUEUE_DEPTH-1:0] rd_ready_kept_q;
  logic [QUEUE_DEPTH-1:0] wr_ready_kept_q;
  logic [QUEUE_DEPTH-1:0] mrd_ready_kept_q;

  for (genvar k = 0; k < QUEUE_DEPTH; k++) begin : g_kept
    logic issued_here;

    assign issued_here = sched_queue_issue_i.valid && (issue_index == INDEX_W'(k));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_ready_kept_q[k]  <= 1'b0;
        wr_ready_kept_q[k]  <= 1'b0;
        mrd_ready_kept_q[k] <= 1'b0;
      end else begin
        rd_ready_kept_q[k] <= queue_sched_rd_cand_o[k].ready
                              && !(issued_here && (sched_queue_issue_i.src == SRC_RQ));
        wr_ready_kept_q[k] <= queue_sched_wr_cand_o[k].ready
                              && !(issued_here && (sched_queue_issue_i.src == SRC_WQ_WR));
        mrd_ready_kept_q[k] <= queue_sched_mrd_cand_o[k].ready
                               && !(issued_here && (sched_queue_issue_i.src == SRC_WQ_MRD));
      end
    end

    ready_held_until_issue :
    assert property (@(posedge clk) disable iff (!rst_n)
      phy_queue_failed_i
      || (!rd_ready_kept_q[k] || queue_sched_rd_cand_o[k].ready)
      && (!wr_ready_kept_q[k] || queue_sched_wr_cand_o[k].ready)
      && (!mrd_ready_kept_q[k] || queue_sched_mrd_cand_o[k].ready));
  end

  // Forwards and merges only for entries that wait for them, from a full line
  forward_request_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    !queue_rdp_fwd_req_o.valid
    || (rd_valid_q[queue_rdp_fwd_req_o.rq_index[INDEX_W-1:0]]
        && rd_forward_q[queue_rdp_fwd_req_o.rq_index[INDEX_W-1:0]]
        && !rd_fwd_sent_q[queue_rdp_fwd_req_o.rq_index[INDEX_W-1:0]]
        && !rd_served_q[queue_rdp_fwd_req_o.rq_index[INDEX_W-1:0]]
        && !rd_poison_q[queue_rdp_fwd_req_o.rq_index[INDEX_W-1:0]]
        && (rd_source_q[queue_rdp_fwd_req_o.rq_index[INDEX_W-1:0]]
            == queue_rdp_fwd_req_o.wq_index[INDEX_W-1:0])
        && wr_valid_q[queue_rdp_fwd_req_o.wq_index[INDEX_W-1:0]]
        && wr_merged_q[queue_rdp_fwd_req_o.wq_index[INDEX_W-1:0]]));

  merge_request_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    !queue_wrp_merge_req_o.valid
    || (wr_valid_q[queue_wrp_merge_req_o.dst_index[INDEX_W-1:0]]
        && wr_from_buffer_q[queue_wrp_merge_req_o.dst_index[INDEX_W-1:0]]
        && !wr_merge_sent_q[queue_wrp_merge_req_o.dst_index[INDEX_W-1:0]]
        && !wr_merged_q[queue_wrp_merge_req_o.dst_index[INDEX_W-1:0]]
        && (wr_source_q[queue_wrp_merge_req_o.dst_index[INDEX_W-1:0]]
            == queue_wrp_merge_req_o.src_index[INDEX_W-1:0])
        && wr_valid_q[queue_wrp_merge_req_o.src_index[INDEX_W-1:0]]
        && wr_merged_q[queue_wrp_merge_req_o.src_index[INDEX_W-1:0]]));

  // Induction invariants: the queue state follows the reference entries
  localparam logic [QIDX_W-1:0] INDEX_END = QIDX_W'(QUEUE_DEPTH);

  indices_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!queue_rdp_fwd_req_o.valid
     || ((queue_rdp_fwd_req_o.rq_index < INDEX_END) && (queue_rdp_fwd_req_o.wq_index < INDEX_END)))
    && (!queue_wrp_merge_req_o.valid
        || ((queue_wrp_merge_req_o.dst_index < INDEX_END)
            && (queue_wrp_merge_req_o.src_index < INDEX_END)))
    && (!unlink.valid || (unlink.index < INDEX_END)));

  // The registered failed picks name at most one read, since every read
  // they weigh is held and so ordered by the age matrix. The queue selects
  // the unlink's source and the answer's host by the pick, so this is what
  // keeps them to one entry.
  read_picks_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n)
    (read_age_valid == rd_valid_q) && at_most_one(read_unlink_pick)
    && at_most_one(read_poison_pick));

  localparam logic [2:0] RQ_FREE = 3'd0;
  localparam logic [2:0] RQ_DRAM = 3'd1;
  localparam logic [2:0] RQ_ISSUED = 3'd2;
  localparam logic [2:0] RQ_FORWARD = 3'd3;
  localparam logic [2:0] RQ_FORWARD_SENT = 3'd4;
  localparam logic [2:0] RQ_RELEASE = 3'd5;
  localparam logic [2:0] RQ_POISON = 3'd6;
  localparam logic [1:0] WQ_FREE = 2'd0;
  localparam logic [1:0] WQ_WAIT = 2'd1;
  localparam logic [1:0] WQ_ISSUED = 2'd2;
  localparam logic [1:0] WQ_RETIRED = 2'd3;
  localparam logic [2:0] MG_FULL = 3'd0;
  localparam logic [2:0] MG_WAIT_SOURCE = 3'd1;
  localparam logic [2:0] MG_REQUESTED = 3'd2;
  localparam logic [2:0] MG_MRD = 3'd3;
  localparam logic [2:0] MG_MRD_ISSUED = 3'd4;

  // Rate of the failed picks. A linked read is unlinked in every cycle that
  // one waits, and a read is answered in every cycle that one waits unless
  // the oldest POISON read is still linked or the only ones are inserted in
  // the cycle before. The order itself is the queue's own age matrix.
  logic [QUEUE_DEPTH-1:0] read_inserted_last_q;
  logic [QUEUE_DEPTH-1:0] read_waiting;
  logic                   oldest_waiting_linked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_inserted_last_q <= '0;
    end else begin
      read_inserted_last_q <= read_insert_entry;
    end
  end

  always_comb begin
    oldest_waiting_linked = 1'b0;
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      read_waiting[k] = (read_state[k] == RQ_POISON);
    end
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      if (read_waiting[k] && read_linked[k] && ((read_older[k] & read_waiting) == '0)) begin
        oldest_waiting_linked = 1'b1;
      end
    end
  end

  // The age matrix orders the held reads, which the induction needs for the
  // picks to find an oldest read
  logic read_order_transitive;

  always_comb begin
    read_order_transitive = 1'b1;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        for (int k = 0; k < QUEUE_DEPTH; k++) begin
          if (read_older[i][j] && read_older[j][k] && !read_older[i][k]) begin
            read_order_transitive = 1'b0;
          end
        end
      end
    end
  end

  read_order_total :
  assert property (@(posedge clk) disable iff (!rst_n) read_order_transitive);

  read_unlink_every_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((read_waiting & read_linked) == '0) || (read_unlink_entry != '0));

  read_poison_every_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((read_waiting & ~read_linked & ~read_inserted_last_q) == '0) || oldest_waiting_linked
    || (read_poison_entry != '0));

  for (genvar k = 0; k < QUEUE_DEPTH; k++) begin : g_state
    logic [        2:0] rd_expected;
    logic [        1:0] wr_expected;
    logic [        2:0] merge_expected;
    logic               fwd_held;
    logic               merge_held;
    logic [COUNT_W-1:0] needed_count;

    assign fwd_held = queue_rdp_fwd_req_o.valid && (queue_rdp_fwd_req_o.rq_index == QIDX_W'(k));
    assign merge_held = queue_wrp_merge_req_o.valid
                        && (queue_wrp_merge_req_o.dst_index == QIDX_W'(k));

    always_comb begin
      if (!rd_valid_q[k]) begin
        rd_expected = RQ_FREE;
      end else if (rd_served_q[k]) begin
        rd_expected = RQ_RELEASE;
      end else if (rd_poison_q[k]) begin
        rd_expected = RQ_POISON;
      end else if (!rd_forward_q[k]) begin
        rd_expected = rd_issued_q[k] ? RQ_ISSUED : RQ_DRAM;
      end else begin
        rd_expected = (rd_fwd_sent_q[k] || fwd_held) ? RQ_FORWARD_SENT : RQ_FORWARD;
      end

      if (!wr_valid_q[k]) begin
        wr_expected = WQ_FREE;
      end else if (wr_issued_q[k]) begin
        wr_expected = WQ_ISSUED;
      end else begin
        wr_expected = wr_retired_q[k] ? WQ_RETIRED : WQ_WAIT;
      end

      if (!wr_valid_q[k] || wr_merged_q[k]) begin
        merge_expected = MG_FULL;
      end else if (wr_from_buffer_q[k]) begin
        merge_expected = (wr_merge_sent_q[k] || merge_held) ? MG_REQUESTED : MG_WAIT_SOURCE;
      end else begin
        merge_expected = (wr_mrd_issued_q[k] || wr_mrd_retired_q[k]) ? MG_MRD_ISSUED : MG_MRD;
      end

      needed_count = COUNT_W'(unlink_pending_q && (unlink_source_q == INDEX_W'(k)));
      for (int r = 0; r < QUEUE_DEPTH; r++) begin
        if (rd_counted[r] && (rd_source_q[r] == INDEX_W'(k))) begin
          needed_count = needed_count + COUNT_W'(1);
        end
        if (wr_valid_q[r] && wr_from_buffer_q[r] && !wr_merged_q[r]
            && (wr_source_q[r] == INDEX_W'(k))) begin
          needed_count = needed_count + COUNT_W'(1);
        end
      end
    end

    read_state_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
      (read_state[k] == rd_expected) && (read_ready[k] == (rd_expected == RQ_DRAM))
      && (!rd_valid_q[k] || (read_host[k] == HOST_W'(rd_host_q[k])))
      && (!rd_valid_q[k] || !rd_forward_q[k] || (read_source[k] == QIDX_W'(rd_source_q[k])))
      && (read_linked[k] == rd_counted[k]));

    // A scrub freed by its result keeps its merge state, which nothing reads
    // while the entry is free
    write_state_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
      (write_state[k] == wr_expected)
      && ((write_merge[k] == merge_expected) || ((k == SCRUB) && !wr_valid_q[k]))
      && (!write_ready[k] || ((wr_expected == WQ_WAIT) && (merge_expected == MG_FULL)))
      && (!merge_read_ready[k] || ((wr_expected == WQ_WAIT) && (merge_expected == MG_MRD)))
      && (!wr_valid_q[k] || (k == SCRUB) || (write_host[k] == HOST_W'(wr_host_q[k])))
      && (!wr_valid_q[k] || !wr_from_buffer_q[k] || (write_source[k] == QIDX_W'(wr_source_q[k])))
      && (!wr_valid_q[k] || (write_addr[k] == mch_dram_addr_t'({wr_line_q[k]})))
      && (write_needed_count[k] == needed_count));

    // The reference entries are consistent among themselves
    reference_consistent :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!rd_fwd_sent_q[k] || (rd_valid_q[k] && rd_forward_q[k] && !rd_served_q[k]))
      && (!rd_issued_q[k] || (rd_valid_q[k] && !rd_forward_q[k] && !rd_served_q[k]))
      && (!rd_forward_q[k] || (rd_source_q[k] != INDEX_W'(SCRUB)))
      && (!wr_merge_sent_q[k] || (wr_valid_q[k] && wr_from_buffer_q[k] && !wr_merged_q[k]))
      && (!(wr_mrd_issued_q[k] || wr_mrd_retired_q[k])
          || (wr_valid_q[k] && wr_partial_q[k] && !wr_from_buffer_q[k] && !wr_merged_q[k]
              && !(wr_mrd_issued_q[k] && wr_mrd_retired_q[k])))
      && (!wr_from_buffer_q[k] || (wr_partial_q[k] && (wr_source_q[k] != INDEX_W'(SCRUB))))
      && (!wr_partial_q[k] || wr_merged_q[k] || !(wr_issued_q[k] || wr_retired_q[k]))
      && (!wr_issued_q[k] || (wr_valid_q[k] && !wr_retired_q[k]))
      && (!wr_retired_q[k] || wr_valid_q[k])
      && (!wr_late_q[k] || (wr_valid_q[k] && wr_merged_q[k] && !wr_from_buffer_q[k] && phy_queue_failed_i
                            && !wr_issued_q[k] && !wr_retired_q[k] && !wr_merge_sent_q[k]))
      && ((k == SCRUB) || !wr_valid_q[k] || (write_before_failure[k] == !wr_late_q[k]))
      && (!wr_owed_q[k] || (settled && !wr_mrd_issued_q[k] && !wr_mrd_retired_q[k]
                            && (!wr_valid_q[k] || wr_merged_q[k])))
      && ((k != SCRUB) || !wr_valid_q[k] || (wr_partial_q[k] && !wr_from_buffer_q[k]))
      && (rd_valid_q[k] || !(rd_forward_q[k] || rd_issued_q[k] || rd_fwd_sent_q[k] || rd_served_q[k]
                             || rd_poison_q[k] || rd_unlinked_q[k]))
      && (!rd_poison_q[k] || (phy_queue_failed_i && !rd_issued_q[k] && !rd_fwd_sent_q[k]))
      && (!rd_unlinked_q[k] || (rd_forward_q[k] && rd_poison_q[k]))
      && (!(rd_poison_q[k] && rd_forward_q[k]) || settled)
      && (!settled_previous_q
          || !(rd_valid_q[k] && !rd_served_q[k]
               && (rd_issued_q[k]
                   || (!rd_poison_q[k] && !(rd_forward_q[k] && (rd_fwd_sent_q[k] || fwd_held))))))
      && (!settled_twice_q || !queue_rdp_fwd_req_o.valid)
      && (wr_valid_q[k] ? (wr_partial_q[k] || wr_merged_q[k])
                        : !(wr_partial_q[k] || wr_from_buffer_q[k] || wr_merge_sent_q[k]
                            || wr_mrd_issued_q[k] || wr_mrd_retired_q[k] || wr_merged_q[k]
                            || wr_issued_q[k] || wr_retired_q[k])));

    // A partial write that finds a tail takes the tail over, so at most one
    // merge counts on an entry
    logic [QUEUE_DEPTH-1:0] merges_from;

    always_comb begin
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        merges_from[j] = wr_valid_q[j] && wr_from_buffer_q[j] && !wr_merged_q[j]
                         && (wr_source_q[j] == INDEX_W'(k));
      end
    end

    one_merge_per_source :
    assert property (@(posedge clk) disable iff (!rst_n)
      at_most_one(merges_from) && ((merges_from == '0) || !write_tail[k]));

    // A tail is a host write whose WR has not retired, one per line
    write_tail_unique :
    assert property (@(posedge clk) disable iff (!rst_n)
      !write_tail[k] || (wr_valid_q[k] && !wr_retired_q[k]
                         && ((write_tail & ~(QUEUE_DEPTH'(1) << k)
                              & (wr_line_q[k] ? wr_line_q : ~wr_line_q)) == '0)));

    // Sources of forwards and merges are held until they are served. A read
    // that gave up its count for a POISON answer no longer reads its source.
    source_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!rd_counted[k] || wr_valid_q[rd_source_q[k]])
      && (!unlink_pending_q || wr_valid_q[unlink_source_q])
      && (!(wr_valid_q[k] && wr_from_buffer_q[k] && !wr_merged_q[k]) || wr_valid_q[wr_source_q[k]]));
  end

  // Reachability
  queues_full :
  cover property (@(posedge clk) disable iff (!rst_n)
    (rd_valid_q == '1) && (wr_valid_q[SCRUB-1:0] == '1));

  forward_released :
  cover property (@(posedge clk) disable iff (!rst_n) |(read_release_entry & rd_forward_q));

  merged_from_buffer_released :
  cover property (@(posedge clk) disable iff (!rst_n) |(write_release_entry & wr_from_buffer_q));

  scrub_written_back_released :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_freed && wr_retired_q[SCRUB]);

  scrub_dropped_at_host_write :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_dropped);

  merged_from_dram_released :
  cover property (@(posedge clk) disable iff (!rst_n)
    |(write_release_entry & wr_partial_q & ~wr_from_buffer_q));

  poisoned_read_released :
  cover property (@(posedge clk) disable iff (!rst_n) |(read_release_entry & rd_poison_q));

  forwarding_read_unlinked :
  cover property (@(posedge clk) disable iff (!rst_n) |read_unlink_entry);

  forward_taken_back :
  cover property (@(posedge clk) disable iff (!rst_n)
    settled && !settled_previous_q && queue_rdp_fwd_req_o.valid && !rdp_queue_fwd_ready_i);

  forward_accepted_at_settle :
  cover property (@(posedge clk) disable iff (!rst_n)
    settled && !settled_previous_q && queue_rdp_fwd_req_o.valid && rdp_queue_fwd_ready_i);

  oldest_poison_read_unlinked :
  cover property (@(posedge clk) disable iff (!rst_n) oldest_waiting_linked && |read_unlink_entry);

  issued_read_at_failure :
  cover property (@(posedge clk) disable iff (!rst_n) settled && |(rd_valid_q & rd_issued_q));

  write_released_without_wr :
  cover property (@(posedge clk) disable iff (!rst_n) |(write_release_entry & ~wr_retired_q));

  merge_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) |write_drop_entry);

  scrub_abandoned_at_failure :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_abandoned);

  issued_merge_dropped :
  cover property (@(posedge clk) disable iff (!rst_n)
    |(write_drop_entry & (wr_mrd_issued_q | wr_mrd_retired_q)));

  owed_line_after_drop :
  cover property (@(posedge clk) disable iff (!rst_n)
    wrp_queue_merge_done_i.valid && !wrp_queue_merge_done_i.src_is_buffer && wr_owed_q[merge_dst_index]);

  write_after_failure_freed :
  cover property (@(posedge clk) disable iff (!rst_n) |(wr_valid_q & wr_late_q));

endmodule
