// Write queue of one subchannel, indexed like the write buffer, with the last
// entry kept for the scrubber. Each line has at most one tail, the youngest
// host write whose WR has not retired, and every new request of the line links
// to it: a write waits for the tail's WR, a partial write merges from it, and a
// read is forwarded from it. Entries are released once their WR has retired
// and no forward or merge still counts on them. In a failed subchannel no
// insert links or becomes a tail, merges are dropped once no read counts on
// their entry, and entries are released without their WR. A write inserted
// after the failure leaves its entry in the next cycle without a release,
// since the arbiter returns its entry and host cap itself.
module mch_write_queue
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
    input logic                        failed_settled_i,

    // Scrubber
    input  logic           scrub_queue_insert_valid_i,
    input  mch_dram_addr_t scrub_queue_insert_addr_i,
    output logic           queue_scrub_insert_ready_o,
    input  logic           scrub_queue_result_valid_i,
    input  logic           scrub_queue_result_write_back_i,
    output logic           queue_scrub_done_valid_o,
    output logic           queue_scrub_done_cancelled_o,
    input  logic           scrub_queue_late_i,
    output logic           queue_scrub_busy_o,

    // Read queue
    output mch_dram_addr_t                   wq_rq_compare_addr_o,
    output logic                             wq_rq_hit_o,
    output logic           [     QIDX_W-1:0] wq_rq_hit_index_o,
    output logic           [QUEUE_DEPTH-1:0] wq_rq_full_o,
    input  logic           [QUEUE_DEPTH-1:0] rq_wq_pending_i,
    input  logic           [QUEUE_DEPTH-1:0] rq_wq_pending_match_i,
    input  mch_wbuf_idx_t                    rq_wq_unlink_i,

    // Scheduler
    output mch_sched_cand_t [QUEUE_DEPTH-1:0]                  queue_sched_wr_cand_o,
    output mch_sched_cand_t [QUEUE_DEPTH-1:0]                  queue_sched_mrd_cand_o,
    output logic            [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] queue_sched_wr_older_o,
    output logic            [QUEUE_DEPTH-1:0][  NUM_BANKS-1:0] queue_sched_wr_bank_sel_o,
    output logic            [       QIDX_W:0]                  queue_sched_wr_count_o,
    output logic                                               wq_host_idle_o,

    // Write and read paths
    output mch_wbuf_idx_t  queue_wrp_alloc_o,
    output mch_merge_req_t queue_wrp_merge_req_o,
    input  logic           wrp_queue_merge_ready_i,
    output mch_ret_alloc_t wq_rdp_ret_alloc_o,

    // Arbiter
    output logic              wq_arb_release_valid_o,
    output logic [HOST_W-1:0] wq_arb_release_host_o
);

  localparam int INDEX_W = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1;
  localparam int SCRUB = QUEUE_DEPTH - 1;
  localparam int COUNT_W = QIDX_W + 1;

  typedef enum logic [1:0] {
    WQ_FREE,
    WQ_WAIT,
    WQ_ISSUED,
    WQ_RETIRED
  } write_state_e;

  typedef enum logic [2:0] {
    MG_FULL,
    MG_WAIT_SOURCE,
    MG_REQUESTED,
    MG_MRD,
    MG_MRD_ISSUED
  } merge_state_e;

  write_state_e   [QUEUE_DEPTH-1:0] state_q;
  write_state_e   [QUEUE_DEPTH-1:0] state_next;
  merge_state_e   [QUEUE_DEPTH-1:0] merge_q;
  merge_state_e   [QUEUE_DEPTH-1:0] merge_next;
  logic           [QUEUE_DEPTH-1:0] tail_q;
  logic           [QUEUE_DEPTH-1:0] before_failure_q;
  logic           [QUEUE_DEPTH-1:0] predecessor_wait_q;
  logic           [     QIDX_W-1:0] predecessor_q          [QUEUE_DEPTH];
  logic           [QUEUE_DEPTH-1:0] wait_read_q            [QUEUE_DEPTH];
  logic           [    COUNT_W-1:0] count_q                [QUEUE_DEPTH];
  logic           [QUEUE_DEPTH-1:0] wr_ready_q;
  logic           [QUEUE_DEPTH-1:0] mrd_ready_q;
  logic           [      AGE_W-1:0] age_q                  [QUEUE_DEPTH];
  logic           [     HOST_W-1:0] host_q                 [QUEUE_DEPTH];
  mch_dram_addr_t                   addr_q                 [QUEUE_DEPTH];
  logic                             scrub_cancelled_q;

  logic           [QUEUE_DEPTH-1:0] valid;
  logic           [QUEUE_DEPTH-1:0] aged;
  logic           [QUEUE_DEPTH-1:0] blocking;
  logic           [QUEUE_DEPTH-1:0] host_free;
  logic           [QUEUE_DEPTH-1:0] alloc_onehot;
  logic           [    INDEX_W-1:0] alloc_index;
  logic                             host_insert;
  logic                             host_write;
  logic                             counts_on_tail;
  logic           [QUEUE_DEPTH-1:0] line_match;
  logic           [QUEUE_DEPTH-1:0] tail_hit;
  logic                             hit;
  logic           [    INDEX_W-1:0] hit_index;
  logic                             scrub_accept;
  logic                             scrub_drop;
  logic                             scrub_alloc;
  logic                             scrub_cancel;
  logic                             scrub_predecessor;
  logic                             scrub_result_free;
  logic                             scrub_retired_free;
  logic                             scrub_abandon;
  logic                             scrub_free;
  logic           [QUEUE_DEPTH-1:0] predecessor_onehot     [QUEUE_DEPTH];
  logic           [QUEUE_DEPTH-1:0] merging;
  logic           [QUEUE_DEPTH-1:0] merge_dependent;
  logic           [QUEUE_DEPTH-1:0] drop_grant;
  logic           [QUEUE_DEPTH-1:0] drop_counted;
  logic           [QUEUE_DEPTH-1:0] failed_release;
  logic           [QUEUE_DEPTH-1:0] insert_onehot;
  logic           [QUEUE_DEPTH-1:0] remove_onehot;
  logic                             issue_wr;
  logic                             issue_mrd;
  logic                             retire_wr;
  logic           [    INDEX_W-1:0] issue_index;
  logic           [    INDEX_W-1:0] retire_index;
  logic           [QUEUE_DEPTH-1:0] merge_waiting;
  logic           [QUEUE_DEPTH-1:0] merge_eligible;
  logic           [QUEUE_DEPTH-1:0] merge_eligible_q;
  logic           [QUEUE_DEPTH-1:0] merge_pick_request;
  logic           [QUEUE_DEPTH-1:0] merge_grant;
  logic                             merge_grant_valid;
  logic           [    INDEX_W-1:0] merge_grant_index;
  logic                             merge_load;
  logic                             merge_launch;
  logic           [QUEUE_DEPTH-1:0] release_request;
  logic           [QUEUE_DEPTH-1:0] release_pick_request;
  logic           [QUEUE_DEPTH-1:0] failed_insert_free;
  logic           [QUEUE_DEPTH-1:0] release_grant;
  logic                             release_grant_valid;
  mch_merge_req_t                   merge_request_q;
  logic                             scrub_done_valid_q;
  logic                             scrub_done_cancelled_q;
  logic           [    COUNT_W-1:0] host_count_q;
  logic                             unused_fields;

  for (genvar k = 0; k < QUEUE_DEPTH; k++) begin : g_vectors
    assign valid[k]    = (state_q[k] != WQ_FREE);
    assign blocking[k] = (state_q[k] == WQ_WAIT);
    assign host_free[k] = (k != SCRUB) && !valid[k];
    assign wq_rq_full_o[k] = valid[k] && (merge_q[k] == MG_FULL);
  end

  // Host insert and write buffer line
  assign host_insert = arb_queue_insert_i.valid;
  assign host_write = host_insert && arb_queue_insert_i.is_write;
  assign counts_on_tail = host_insert && (!arb_queue_insert_i.is_write || arb_queue_insert_i.partial);
  assign alloc_onehot = host_free & (~host_free + QUEUE_DEPTH'(1));

  always_comb begin
    alloc_index = '0;
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      if (alloc_onehot[k]) begin
        alloc_index = alloc_index | INDEX_W'(k);
      end
    end
  end

  assign queue_wrp_alloc_o = '{valid: host_write, index: QIDX_W'(alloc_index)};

  // Line compare. The scrubber gets the compare port only in cycles without a
  // host insert.
  assign queue_scrub_insert_ready_o = !host_insert && !valid[SCRUB] && !phy_queue_failed_i;
  assign scrub_accept = scrub_queue_insert_valid_i && queue_scrub_insert_ready_o;
  assign wq_rq_compare_addr_o = host_insert ? arb_queue_insert_i.dram : scrub_queue_insert_addr_i;

  for (genvar k = 0; k < QUEUE_DEPTH; k++) begin : g_compare
    assign line_match[k] = valid[k] && (addr_q[k] == wq_rq_compare_addr_o);
  end

  assign tail_hit = phy_queue_failed_i ? '0 : line_match & tail_q;
  assign hit      = |tail_hit;

  always_comb begin
    hit_index = '0;
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      if (tail_hit[k]) begin
        hit_index = hit_index | INDEX_W'(k);
      end
    end
  end

  assign wq_rq_hit_o = hit;
  assign wq_rq_hit_index_o = QIDX_W'(hit_index);

  // Scrub against host writes. A scrub that finds a host write of its line is
  // dropped, since its write-back could land after that write. A host write
  // cancels a scrub whose RD has not issued and otherwise waits behind it.
  assign scrub_drop = scrub_accept && hit;
  assign scrub_alloc = scrub_accept && !hit;
  assign scrub_cancel = host_write && line_match[SCRUB] && blocking[SCRUB]
      && (merge_q[SCRUB] == MG_MRD) && !phy_queue_failed_i;
  assign scrub_predecessor = line_match[SCRUB] && blocking[SCRUB] && !scrub_cancelled_q
      && (merge_q[SCRUB] != MG_MRD) && !phy_queue_failed_i;

  assign insert_onehot = (host_write ? alloc_onehot : '0)
      | (scrub_alloc ? QUEUE_DEPTH'(1) << SCRUB : '0);

  // Scheduler and PHY events
  assign issue_wr = sched_queue_issue_i.valid && (sched_queue_issue_i.src == SRC_WQ_WR);
  assign issue_mrd = sched_queue_issue_i.valid && (sched_queue_issue_i.src == SRC_WQ_MRD);
  assign retire_wr = phy_queue_retire_i.valid && (phy_queue_retire_i.src == SRC_WQ_WR);
  assign issue_index = sched_queue_issue_i.index[INDEX_W-1:0];
  assign retire_index = phy_queue_retire_i.index[INDEX_W-1:0];

  // Merge requests from a buffer source. The eligible vector is registered
  // to keep the predecessor read off the pick, and the pick qualifies it again
  // with each entry's own merge state, so an entry that was granted or dropped
  // since is never picked. A predecessor that holds full data keeps it while a
  // merge counts on it, so that half of the condition cannot go stale. The
  // failure, which comes late from the recovery, only masks the grant.
  assign merge_load = !merge_request_q.valid || wrp_queue_merge_ready_i;
  assign merge_launch = merge_load && !phy_queue_failed_i;

  for (genvar k = 0; k < QUEUE_DEPTH; k++) begin : g_merge_eligible
    assign merge_waiting[k] = valid[k] && (merge_q[k] == MG_WAIT_SOURCE);
    assign merge_eligible[k] = merge_waiting[k] && !phy_queue_failed_i
        && wq_rq_full_o[predecessor_q[k][INDEX_W-1:0]];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_eligible_q <= '0;
    end else begin
      merge_eligible_q <= merge_eligible;
    end
  end

  assign merge_pick_request = merge_eligible_q & merge_waiting;

  mch_rr_pick #(
      .N(QUEUE_DEPTH)
  ) u_merge_pick (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_i        (merge_pick_request),
      .advance_i    (merge_load),
      .grant_o      (merge_grant),
      .grant_valid_o(merge_grant_valid),
      .grant_index_o(merge_grant_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_request_q <= '0;
    end else if (merge_load) begin
      merge_request_q.valid <= merge_grant_valid && !phy_queue_failed_i;
      merge_request_q.dst_index <= QIDX_W'(merge_grant_index);
      merge_request_q.src_index <= predecessor_q[merge_grant_index];
    end
  end

  assign queue_wrp_merge_req_o = merge_request_q;

  // Merge drop in a failed subchannel. A merge is dropped once no read
  // counts on its entry any more. A host write that finds a tail takes the
  // tail over, so at most one partial write merges from an entry, and every
  // merge can be dropped in the same cycle with one decrement per source.
  for (genvar j = 0; j < QUEUE_DEPTH; j++) begin : g_merging
    always_comb begin
      predecessor_onehot[j] = '0;
      predecessor_onehot[j][predecessor_q[j][INDEX_W-1:0]] = 1'b1;
    end

    assign merging[j] = valid[j]
        && ((merge_q[j] == MG_WAIT_SOURCE) || (merge_q[j] == MG_REQUESTED));
  end

  always_comb begin
    merge_dependent = '0;
    drop_counted    = '0;
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      if (merging[j]) begin
        merge_dependent = merge_dependent | predecessor_onehot[j];
      end
      if (drop_grant[j] && (merge_q[j] == MG_WAIT_SOURCE)) begin
        drop_counted = drop_counted | predecessor_onehot[j];
      end
    end
  end

  // A merge RD that was out at the failure is dropped too, without waiting for
  // its line. The read return hands such lines over one by one after the
  // failure, too late for the bound. A line that comes after the drop lands on
  // a free entry or on a write accepted since F, whose data is never used,
  // and its done meets an entry without a merge, which ignores it.
  for (genvar k = 0; k < QUEUE_DEPTH; k++) begin : g_drop
    assign drop_grant[k] = failed_settled_i && (k != SCRUB) && valid[k]
        && ((merge_q[k] == MG_WAIT_SOURCE) || (merge_q[k] == MG_MRD)
            || (merge_q[k] == MG_MRD_ISSUED))
        && (count_q[k] == COUNT_W'(merge_dependent[k]));
  end

  // Release queue for host entries. The scrub entry is freed on its own.
  // Once failed, an entry whose WR never retired is released as soon as no
  // buffer merge of its own is in flight and nothing counts on it.
  for (genvar k = 0; k < QUEUE_DEPTH; k++) begin : g_release_request
    assign failed_release[k] = failed_settled_i && (merge_q[k] == MG_FULL)
        && ((state_q[k] == WQ_WAIT) || (state_q[k] == WQ_ISSUED));
    assign release_request[k] = (k != SCRUB) && (count_q[k] == '0)
        && ((state_q[k] == WQ_RETIRED) || failed_release[k]);
  end

  // A write inserted from F on is freed in the cycle after its insert, with
  // no release to the arbiter, which returns its entry and host cap itself
  // when it completes the write ERROR. It still takes an entry for that one
  // cycle, so that the failed flag stays off the insert select and its line
  // goes to a buffer line that no other entry holds. Nothing can link to it
  // or issue it. The release pick serves only the entries queued before F.
  for (genvar k = 0; k < QUEUE_DEPTH; k++) begin : g_failed_insert
    assign failed_insert_free[k] = (k != SCRUB) && valid[k] && !before_failure_q[k];
  end

  assign release_pick_request = release_request & before_failure_q;

  mch_queue_release #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_release (
      .clk                  (clk),
      .rst_n                (rst_n),
      .entry_release_i      (release_pick_request),
      .entry_host_i         (host_q),
      .release_grant_o      (release_grant),
      .release_grant_valid_o(release_grant_valid),
      .release_arb_valid_o  (wq_arb_release_valid_o),
      .release_arb_host_o   (wq_arb_release_host_o)
  );

  // Scrub completion. A cancelled scrub still completes the RD that the
  // scheduler may already have seen ready, but it never writes back.
  assign scrub_result_free = scrub_queue_result_valid_i
      && (!scrub_queue_result_write_back_i || scrub_cancelled_q);
  assign scrub_retired_free = (state_q[SCRUB] == WQ_RETIRED);

  // A failed subchannel ends its scrub unless the RD is out, whose slot will
  // still report a result
  assign scrub_abandon = failed_settled_i && (((state_q[SCRUB] == WQ_WAIT)
      && ((merge_q[SCRUB] == MG_MRD) || (merge_q[SCRUB] == MG_FULL)))
      || (state_q[SCRUB] == WQ_ISSUED));
  assign scrub_free = scrub_result_free || scrub_retired_free || scrub_abandon;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_cancelled_q <= 1'b0;
    end else if (scrub_alloc || scrub_cancel) begin
      scrub_cancelled_q <= scrub_cancel;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_done_valid_q     <= 1'b0;
      scrub_done_cancelled_q <= 1'b0;
    end else if (scrub_drop || scrub_free || scrub_done_valid_q) begin
      scrub_done_valid_q     <= scrub_drop || scrub_free;
      scrub_done_cancelled_q <= scrub_drop || (scrub_result_free && scrub_cancelled_q);
    end
  end

  assign queue_scrub_done_valid_o = scrub_done_valid_q;
  assign queue_scrub_done_cancelled_o = scrub_done_cancelled_q;
  assign queue_scrub_busy_o = valid[SCRUB];

  assign remove_onehot = release_grant | failed_insert_free
      | (scrub_free ? QUEUE_DEPTH'(1) << SCRUB : '0);

  // Candidates of a failed subchannel
  // The failed flag comes late from the recovery, so the candidates are masked
  // from a copy of it one cycle later. The recovery holds the scheduler from
  // before the failure on, so nothing can be placed in the cycle between.
  logic failed_offer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_offer_q <= 1'b0;
    end else if (failed_offer_q != phy_queue_failed_i) begin
      failed_offer_q <= phy_queue_failed_i;
    end
  end

  // Entries
  for (genvar k = 0; k < QUEUE_DEPTH; k++) begin : g_entry
    logic issue_wr_here;
    logic issue_mrd_here;
    logic retire_here;
    logic merge_done_here;
    logic tail_counted;
    logic forward_done_counted;
    logic merge_done_counted;
    logic unlink_counted;
    logic drop_here_counted;
    logic wr_condition;
    logic mrd_condition;

    assign issue_wr_here = issue_wr && (issue_index == INDEX_W'(k));
    assign issue_mrd_here = issue_mrd && (issue_index == INDEX_W'(k));
    assign retire_here = retire_wr && (retire_index == INDEX_W'(k));
    assign merge_done_here = wrp_queue_merge_done_i.valid
        && (wrp_queue_merge_done_i.dst_index[INDEX_W-1:0] == INDEX_W'(k));

    always_comb begin
      state_next[k] = state_q[k];
      unique case (state_q[k])
        WQ_FREE: begin
          if (insert_onehot[k]) begin
            state_next[k] = WQ_WAIT;
          end
        end
        WQ_WAIT: begin
          if (release_grant[k] || failed_insert_free[k]
              || ((k == SCRUB) && (scrub_result_free || scrub_abandon))) begin
            state_next[k] = WQ_FREE;
          end else if (issue_wr_here) begin
            state_next[k] = WQ_ISSUED;
          end
        end
        WQ_ISSUED: begin
          if (release_grant[k] || ((k == SCRUB) && scrub_abandon)) begin
            state_next[k] = WQ_FREE;
          end else if (retire_here) begin
            state_next[k] = WQ_RETIRED;
          end
        end
        WQ_RETIRED: begin
          if (release_grant[k] || (k == SCRUB)) begin
            state_next[k] = WQ_FREE;
          end
        end
        default: state_next[k] = WQ_FREE;
      endcase
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[k] <= WQ_FREE;
      end else if (state_next[k] != state_q[k]) begin
        state_q[k] <= state_next[k];
      end
    end

    always_comb begin
      merge_next[k] = merge_q[k];
      if (insert_onehot[k]) begin
        if (phy_queue_failed_i) begin
          merge_next[k] = MG_FULL;
        end else if ((k == SCRUB) || (arb_queue_insert_i.partial && !hit)) begin
          merge_next[k] = MG_MRD;
        end else if (arb_queue_insert_i.partial) begin
          merge_next[k] = MG_WAIT_SOURCE;
        end else begin
          merge_next[k] = MG_FULL;
        end
      end else if (drop_grant[k]) begin
        merge_next[k] = MG_FULL;
      end else begin
        unique case (merge_q[k])
          MG_WAIT_SOURCE: begin
            if (merge_grant[k] && merge_launch) begin
              merge_next[k] = MG_REQUESTED;
            end
          end
          MG_REQUESTED: begin
            if (merge_done_here) begin
              merge_next[k] = MG_FULL;
            end
          end
          MG_MRD: begin
            if (issue_mrd_here) begin
              merge_next[k] = MG_MRD_ISSUED;
            end
          end
          MG_MRD_ISSUED: begin
            if ((k == SCRUB) ? (scrub_queue_result_valid_i && !scrub_result_free)
                             : merge_done_here) begin
              merge_next[k] = MG_FULL;
            end
          end
          default: merge_next[k] = merge_q[k];
        endcase
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        merge_q[k] <= MG_FULL;
      end else if (merge_next[k] != merge_q[k]) begin
        merge_q[k] <= merge_next[k];
      end
    end

    // Tail of the line until a younger host write arrives, the WR retires or
    // the entry is released without it
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tail_q[k] <= 1'b0;
      end else if (insert_onehot[k] || retire_here || (host_write && tail_hit[k])
                   || release_grant[k]) begin
        tail_q[k] <= insert_onehot[k] && (k != SCRUB) && !phy_queue_failed_i;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        before_failure_q[k] <= 1'b0;
      end else if (insert_onehot[k]) begin
        before_failure_q[k] <= !phy_queue_failed_i;
      end
    end

    // Older write of the line whose WR must go first. The wait is checked as
    // a level on the predecessor, which cannot be freed within a cycle of its
    // WR issue.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        predecessor_wait_q[k] <= 1'b0;
      end else if (insert_onehot[k]) begin
        predecessor_wait_q[k] <= (k != SCRUB) && (hit || scrub_predecessor);
      end else if (release_grant[k]) begin
        predecessor_wait_q[k] <= 1'b0;
      end else if (predecessor_wait_q[k] && !blocking[predecessor_q[k][INDEX_W-1:0]]) begin
        predecessor_wait_q[k] <= 1'b0;
      end
    end

    // Older DRAM reads of the line, each cleared once it has retired
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_read_q[k] <= '0;
      end else if (insert_onehot[k]) begin
        wait_read_q[k] <= phy_queue_failed_i ? '0 : rq_wq_pending_match_i;
      end else if (|wait_read_q[k]) begin
        wait_read_q[k] <= wait_read_q[k] & rq_wq_pending_i;
      end
    end

    // Forwards and merges that rely on this entry
    assign tail_counted = counts_on_tail && tail_hit[k];
    assign forward_done_counted = rdp_queue_fwd_done_i.valid
        && (rdp_queue_fwd_done_i.wq_index[INDEX_W-1:0] == INDEX_W'(k));
    assign merge_done_counted = wrp_queue_merge_done_i.valid && wrp_queue_merge_done_i.src_is_buffer
        && (wrp_queue_merge_done_i.src_index[INDEX_W-1:0] == INDEX_W'(k));
    assign unlink_counted = rq_wq_unlink_i.valid
        && (rq_wq_unlink_i.index[INDEX_W-1:0] == INDEX_W'(k));
    assign drop_here_counted = drop_counted[k];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[k] <= '0;
      end else if (tail_counted || forward_done_counted || merge_done_counted || unlink_counted
                   || drop_here_counted) begin
        count_q[k] <= count_q[k] + COUNT_W'(tail_counted) - COUNT_W'(forward_done_counted)
            - COUNT_W'(unlink_counted) - COUNT_W'(drop_here_counted)
            - COUNT_W'(merge_done_counted);
      end
    end

    // Ready flags hold until the command issues or the subchannel fails
    assign wr_condition = blocking[k] && (merge_q[k] == MG_FULL) && !predecessor_wait_q[k]
        && (wait_read_q[k] == '0) && !phy_queue_failed_i;
    assign mrd_condition = blocking[k] && (merge_q[k] == MG_MRD) && !predecessor_wait_q[k]
        && !phy_queue_failed_i;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_ready_q[k] <= 1'b0;
      end else if (issue_wr_here || (wr_condition && !wr_ready_q[k])
                   || (wr_ready_q[k] && failed_settled_i)) begin
        wr_ready_q[k] <= !issue_wr_here && !failed_settled_i;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mrd_ready_q[k] <= 1'b0;
      end else if (issue_mrd_here || (mrd_condition && !mrd_ready_q[k])
                   || (mrd_ready_q[k] && failed_settled_i)) begin
        mrd_ready_q[k] <= !issue_mrd_here && !failed_settled_i;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        age_q[k] <= '0;
      end else if (insert_onehot[k]) begin
        age_q[k] <= regs_queue_age_cap_i;
      end else if (age_q[k] != '0) begin
        age_q[k] <= age_q[k] - AGE_W'(1);
      end
    end

    always_ff @(posedge clk) begin
      if (insert_onehot[k]) begin
        host_q[k]        <= arb_queue_insert_i.host;
        addr_q[k]        <= wq_rq_compare_addr_o;
        predecessor_q[k] <= hit ? QIDX_W'(hit_index) : QIDX_W'(SCRUB);
      end
    end

    // The scheduler's bank lookup reads this copy, to keep it off the address.
    // It loads in every cycle that the entry is free rather than on the insert,
    // which comes late after the scrub's line compare, and so holds the
    // inserted bank from the insert on.
    always_ff @(posedge clk) begin
      if (!valid[k]) begin
        queue_sched_wr_bank_sel_o[k] <= NUM_BANKS'(1) << {wq_rq_compare_addr_o.bg,
                                                          wq_rq_compare_addr_o.bank};
      end
    end

    // A late scrub counts as aged from its placement to its release
    assign aged[k] = valid[k] && ((age_q[k] == '0) || ((k == SCRUB) && scrub_queue_late_i));

    assign queue_sched_wr_cand_o[k] = '{
            ready: wr_ready_q[k] && !failed_offer_q,
            aged: aged[k],
            host: (k == SCRUB) ? '0 : host_q[k],
            dram: addr_q[k]
        };
    assign queue_sched_mrd_cand_o[k] = '{
            ready: mrd_ready_q[k] && !failed_offer_q,
            aged: aged[k],
            host: (k == SCRUB) ? '0 : host_q[k],
            dram: addr_q[k]
        };
  end

  mch_age_matrix #(
      .N(QUEUE_DEPTH)
  ) u_age (
      .clk     (clk),
      .rst_n   (rst_n),
      .insert_i(insert_onehot),
      .remove_i(remove_onehot),
      .older_o (queue_sched_wr_older_o)
  );

  // Valid entries. Only host entries are counted in a register, and the scrub
  // entry is added from its state flop, so that the scrubber's line compare
  // stays off the count.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_count_q <= '0;
    end else if (host_write || release_grant_valid || (failed_insert_free != '0)) begin
      host_count_q <= host_count_q + COUNT_W'(host_write) - COUNT_W'(release_grant_valid)
          - COUNT_W'(failed_insert_free != '0);
    end
  end

  assign queue_sched_wr_count_o = host_count_q + COUNT_W'(valid[SCRUB]);
  assign wq_host_idle_o = (host_count_q == '0);

  // Return slot owner of a merge or scrub RD, in its issue cycle
  always_comb begin
    wq_rdp_ret_alloc_o          = '0;
    wq_rdp_ret_alloc_o.valid    = issue_mrd;
    wq_rdp_ret_alloc_o.slot     = sched_queue_issue_i.ret_slot;
    wq_rdp_ret_alloc_o.kind     = (issue_index == INDEX_W'(SCRUB)) ? RET_SCRUB : RET_MERGE;
    wq_rdp_ret_alloc_o.host     = host_q[issue_index];
    wq_rdp_ret_alloc_o.wq_index = sched_queue_issue_i.index;
  end

  assign unused_fields = ^{arb_queue_insert_i.poison, arb_queue_insert_i.tag,
      phy_queue_retire_i.ret_slot, rdp_queue_fwd_done_i.rq_index,
      wrp_queue_merge_done_i.poisoned};

endmodule
