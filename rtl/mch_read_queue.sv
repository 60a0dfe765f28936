// Read queue of one subchannel. A read that hits a queued host write of its
// line (the write queue tells us which one) waits until that write holds full
// data and is then forwarded from the write buffer; any other read goes to
// DRAM and is ready at once. Entries leave through a release queue, one per
// cycle, after their RD retired or their forward is done. Once the subchannel
// has failed, every read whose forward has not yet read the write buffer is
// answered POISON through a free return slot, one per cycle and oldest first.
module mch_read_queue
  import mch_pkg::*;
#(
    parameter int QUEUE_DEPTH = 32
) (
    input logic clk,
    input logic rst_n,

    input mch_insert_t                arb_queue_insert_i,
    input logic           [AGE_W-1:0] regs_queue_age_cap_i,
    input mch_col_issue_t             sched_queue_issue_i,
    input mch_retire_t                phy_queue_retire_i,
    input mch_fwd_done_t              rdp_queue_fwd_done_i,
    input logic                       phy_queue_failed_i,
    input logic                       failed_settled_i,

    // Write queue
    input  mch_dram_addr_t                   wq_rq_compare_addr_i,
    input  logic                             wq_rq_hit_i,
    input  logic           [     QIDX_W-1:0] wq_rq_hit_index_i,
    input  logic           [QUEUE_DEPTH-1:0] wq_rq_full_i,
    output logic           [QUEUE_DEPTH-1:0] rq_wq_pending_o,
    output logic           [QUEUE_DEPTH-1:0] rq_wq_pending_match_o,
    output mch_wbuf_idx_t                    rq_wq_unlink_o,

    // Scheduler
    output mch_sched_cand_t [QUEUE_DEPTH-1:0]                  queue_sched_rd_cand_o,
    output logic            [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] queue_sched_rd_older_o,
    output logic            [QUEUE_DEPTH-1:0][  NUM_BANKS-1:0] queue_sched_rd_bank_sel_o,
    output logic            [       QIDX_W:0]                  queue_sched_rd_count_o,

    // Read path
    output mch_ret_alloc_t              rq_rdp_ret_alloc_o,
    output mch_fwd_req_t                queue_rdp_fwd_req_o,
    input  logic                        rdp_queue_fwd_ready_i,
    output logic                        queue_rdp_poison_valid_o,
    output logic           [HOST_W-1:0] queue_rdp_poison_host_o,
    output logic           [ TAG_W-1:0] queue_rdp_poison_tag_o,
    input  logic                        rdp_queue_poison_ready_i,

    // Arbiter
    output logic              rq_arb_release_valid_o,
    output logic [HOST_W-1:0] rq_arb_release_host_o
);

  localparam int INDEX_W = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1;

  typedef enum logic [2:0] {
    RQ_FREE,
    RQ_DRAM,
    RQ_ISSUED,
    RQ_FORWARD,
    RQ_FORWARD_SENT,
    RQ_RELEASE,
    RQ_POISON
  } read_state_e;

  read_state_e    [QUEUE_DEPTH-1:0] state_q;
  read_state_e    [QUEUE_DEPTH-1:0] state_next;
  logic           [QUEUE_DEPTH-1:0] ready_q;
  logic           [      AGE_W-1:0] age_q                [QUEUE_DEPTH];
  logic           [QUEUE_DEPTH-1:0] aged_q;
  logic           [     HOST_W-1:0] host_q               [QUEUE_DEPTH];
  logic           [      TAG_W-1:0] tag_q                [QUEUE_DEPTH];
  logic           [     QIDX_W-1:0] source_q             [QUEUE_DEPTH];
  mch_dram_addr_t                   addr_q               [QUEUE_DEPTH];

  logic           [QUEUE_DEPTH-1:0] free;
  logic           [QUEUE_DEPTH-1:0] alloc_onehot;
  logic                             read_insert;
  logic           [QUEUE_DEPTH-1:0] insert_onehot;
  logic           [QUEUE_DEPTH-1:0] forward_waiting;
  logic           [QUEUE_DEPTH-1:0] forward_eligible;
  logic           [QUEUE_DEPTH-1:0] forward_eligible_q;
  logic           [QUEUE_DEPTH-1:0] forward_pick_request;
  logic           [QUEUE_DEPTH-1:0] forward_grant;
  logic                             forward_grant_valid;
  logic           [    INDEX_W-1:0] forward_grant_index;
  logic                             forward_load;
  logic                             forward_launch;
  logic                             forward_drop;
  logic                             failed_settled_q;
  logic           [QUEUE_DEPTH-1:0] release_request;
  logic           [QUEUE_DEPTH-1:0] release_grant;
  logic                             release_grant_valid;
  logic                             issue_rd;
  logic                             retire_rd;
  logic           [    INDEX_W-1:0] issue_index;
  logic           [    INDEX_W-1:0] retire_index;
  logic           [    INDEX_W-1:0] forward_done_index;
  logic           [       QIDX_W:0] count_q;
  mch_fwd_req_t                     forward_request_q;
  logic           [QUEUE_DEPTH-1:0] linked_q;
  logic           [QUEUE_DEPTH-1:0] poison_waiting;
  logic           [QUEUE_DEPTH-1:0] poison_joining;
  logic           [QUEUE_DEPTH-1:0] unlink_eligible;
  logic           [QUEUE_DEPTH-1:0] unlink_request;
  logic           [QUEUE_DEPTH-1:0] unlink_grant;
  logic                             unlink_grant_valid;
  logic           [     QIDX_W-1:0] unlink_source;
  mch_wbuf_idx_t                    unlink_q;
  logic           [QUEUE_DEPTH-1:0] poison_eligible;
  logic           [QUEUE_DEPTH-1:0] poison_request;
  logic           [QUEUE_DEPTH-1:0] poison_ahead;
  logic           [QUEUE_DEPTH-1:0] poison_grant;
  logic                             poison_grant_valid;
  logic           [     HOST_W-1:0] poison_host;
  logic           [      TAG_W-1:0] poison_tag;
  logic                             poison_load;
  logic                             poison_valid_q;
  logic           [     HOST_W-1:0] poison_host_q;
  logic           [      TAG_W-1:0] poison_tag_q;
  logic                             unused_fields;

  // Allocation, lowest free entry first. The pick is registered from this
  // cycle's free entries less the one taken now, so the insert drives the age
  // matrix and the ready flags straight from a flop. An entry freed in this
  // cycle is offered one cycle later, which costs nothing because the
  // arbiter sees the release later still.
  logic           [QUEUE_DEPTH-1:0] alloc_onehot_q;

  for (genvar k = 0; k < QUEUE_DEPTH; k++) begin : g_free
    assign free[k] = (state_q[k] == RQ_FREE);
  end

  // The next entry is found both with and without this cycle's insert, and the
  // late insert valid picks one of the two at the end
  logic [QUEUE_DEPTH-1:0] alloc_kept;
  logic [QUEUE_DEPTH-1:0] alloc_first;
  logic [QUEUE_DEPTH-1:0] alloc_kept_first;

  assign alloc_kept = free & ~alloc_onehot_q;
  assign alloc_first = free & (~free + QUEUE_DEPTH'(1));
  assign alloc_kept_first = alloc_kept & (~alloc_kept + QUEUE_DEPTH'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_onehot_q <= QUEUE_DEPTH'(1);
    end else begin
      alloc_onehot_q <= read_insert ? alloc_kept_first : alloc_first;
    end
  end

  assign alloc_onehot = alloc_onehot_q;
  assign read_insert = arb_queue_insert_i.valid && !arb_queue_insert_i.is_write;
  assign insert_onehot = read_insert ? alloc_onehot : '0;

  // Scheduler and PHY events
  assign issue_rd = sched_queue_issue_i.valid && (sched_queue_issue_i.src == SRC_RQ);
  assign retire_rd = phy_queue_retire_i.valid && (phy_queue_retire_i.src == SRC_RQ);
  assign issue_index = sched_queue_issue_i.index[INDEX_W-1:0];
  assign retire_index = phy_queue_retire_i.index[INDEX_W-1:0];
  assign forward_done_index = rdp_queue_fwd_done_i.rq_index[INDEX_W-1:0];

  // Forward picks. The eligible vector is registered to keep the source read
  // off the pick, and the pick checks each entry's own state again, so an
  // entry that was granted or poisoned since is never picked. The source write
  // keeps its full data while the read counts on it. The failure, which comes
  // late from the recovery, only masks the grant.
  assign forward_load = !forward_request_q.valid || rdp_queue_fwd_ready_i;
  assign forward_launch = forward_load && !phy_queue_failed_i;

  // A forward that the read return has not accepted by the settle cycle is
  // taken back in the cycle after it. It may wait for a return slot, and the
  // slots can all wait on a held data channel while the read keeps its count
  // on the write entry. The read return accepts nothing after the settle
  // cycle, and waiting that one cycle keeps the failed flag off its accept.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_settled_q <= 1'b0;
    end else if (failed_settled_i && !failed_settled_q) begin
      failed_settled_q <= 1'b1;
    end
  end

  assign forward_drop = forward_request_q.valid && failed_settled_q;

  for (genvar k = 0; k < QUEUE_DEPTH; k++) begin : g_forward_eligible
    assign forward_waiting[k] = (state_q[k] == RQ_FORWARD);
    assign forward_eligible[k] = forward_waiting[k] && !phy_queue_failed_i
        && wq_rq_full_i[source_q[k][INDEX_W-1:0]];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_eligible_q <= '0;
    end else begin
      forward_eligible_q <= forward_eligible;
    end
  end

  assign forward_pick_request = forward_eligible_q & forward_waiting;

  mch_rr_pick #(
      .N(QUEUE_DEPTH)
  ) u_forward_pick (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_i        (forward_pick_request),
      .advance_i    (forward_load),
      .grant_o      (forward_grant),
      .grant_valid_o(forward_grant_valid),
      .grant_index_o(forward_grant_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_request_q <= '0;
    end else if (forward_load) begin
      forward_request_q.valid <= forward_grant_valid && !phy_queue_failed_i;
      forward_request_q.rq_index <= QIDX_W'(forward_grant_index);
      forward_request_q.wq_index <= source_q[forward_grant_index];
      forward_request_q.host <= host_q[forward_grant_index];
      forward_request_q.tag <= tag_q[forward_grant_index];
    end else if (forward_drop) begin
      forward_request_q.valid <= 1'b0;
    end
  end

  assign queue_rdp_fwd_req_o = forward_request_q;

  // Failed subchannel. A read that was waiting for a forward, or whose forward
  // was taken back, first gives back its count on the write entry, one per
  // cycle and without a return slot, so that write entries are freed even
  // while every slot waits on a held data channel. Only then is it answered
  // POISON.
  for (genvar k = 0; k < QUEUE_DEPTH; k++) begin : g_failed_eligible
    assign poison_waiting[k]  = (state_q[k] == RQ_POISON);
    assign unlink_eligible[k] = poison_waiting[k] && linked_q[k];
    assign poison_eligible[k] = poison_waiting[k] && !linked_q[k];
  end

  // The picks are registered and take the entries of the next cycle. Reads
  // that the settled failure moves join at once, and a read inserted after
  // the failure joins a cycle after its insert, once the age matrix holds it.
  // A read unlinked now counts as unlinked for the POISON pick, so that an
  // unlink holds the answers back for one cycle only.
  assign unlink_request = unlink_eligible | (poison_joining & linked_q);
  assign poison_request = poison_eligible | unlink_grant | (poison_joining & ~linked_q);
  assign poison_ahead   = poison_waiting | poison_joining;

  // Unlinks go oldest first as well
  mch_oldest_pick #(
      .N(QUEUE_DEPTH)
  ) u_unlink_pick (
      .clk          (clk),
      .rst_n        (rst_n),
      .eligible_i   (unlink_eligible),
      .req_i        (unlink_request),
      .ahead_i      (unlink_request),
      .older_i      (queue_sched_rd_older_o),
      .take_i       (1'b1),
      .grant_o      (unlink_grant),
      .grant_valid_o(unlink_grant_valid)
  );

  always_comb begin
    unlink_source = '0;
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      unlink_source = unlink_source | (source_q[k] & {QIDX_W{unlink_grant[k]}});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unlink_q <= '0;
    end else if (unlink_grant_valid || unlink_q.valid) begin
      unlink_q.valid <= unlink_grant_valid;
      unlink_q.index <= unlink_source;
    end
  end

  assign rq_wq_unlink_o = unlink_q;

  assign poison_load = !poison_valid_q || rdp_queue_poison_ready_i;

  // Oldest first, by the scheduler's age order. Entries freed at their RD's
  // retirement let younger reads in before the failure, and those must not
  // take the answers ahead of the reads queued before them. A linked read
  // counts as older too, so that no read inserted after it passes it while
  // it waits for its unlink.
  mch_oldest_pick #(
      .N(QUEUE_DEPTH)
  ) u_poison_pick (
      .clk          (clk),
      .rst_n        (rst_n),
      .eligible_i   (poison_eligible),
      .req_i        (poison_request),
      .ahead_i      (poison_ahead),
      .older_i      (queue_sched_rd_older_o),
      .take_i       (poison_load),
      .grant_o      (poison_grant),
      .grant_valid_o(poison_grant_valid)
  );

  // Host and tag by the one-hot grant, which the pick's checker asserts
  always_comb begin
    poison_host = '0;
    poison_tag  = '0;
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      poison_host = poison_host | (host_q[k] & {HOST_W{poison_grant[k]}});
      poison_tag  = poison_tag | (tag_q[k] & {TAG_W{poison_grant[k]}});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_valid_q <= 1'b0;
    end else if (poison_load) begin
      poison_valid_q <= poison_grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (poison_load && poison_grant_valid) begin
      poison_host_q <= poison_host;
      poison_tag_q  <= poison_tag;
    end
  end

  assign queue_rdp_poison_valid_o = poison_valid_q;
  assign queue_rdp_poison_host_o  = poison_host_q;
  assign queue_rdp_poison_tag_o   = poison_tag_q;

  // Release queue
  for (genvar k = 0; k < QUEUE_DEPTH; k++) begin : g_release_request
    assign release_request[k] = (state_q[k] == RQ_RELEASE);
  end

  mch_queue_release #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_release (
      .clk                  (clk),
      .rst_n                (rst_n),
      .entry_release_i      (release_request),
      .entry_host_i         (host_q),
      .release_grant_o      (release_grant),
      .release_grant_valid_o(release_grant_valid),
      .release_arb_valid_o  (rq_arb_release_valid_o),
      .release_arb_host_o   (rq_arb_release_host_o)
  );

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
    logic issue_here;
    logic retire_here;
    logic forward_done_here;
    logic forward_drop_here;

    assign issue_here = issue_rd && (issue_index == INDEX_W'(k));
    assign retire_here = retire_rd && (retire_index == INDEX_W'(k));
    assign forward_done_here = rdp_queue_fwd_done_i.valid && (forward_done_index == INDEX_W'(k));
    assign forward_drop_here = forward_drop
        && (forward_request_q.rq_index[INDEX_W-1:0] == INDEX_W'(k));

    // No forward launches once failed, so every waiting forward moves
    assign poison_joining[k] = failed_settled_i
        && (((state_q[k] == RQ_DRAM) && !issue_here) || (state_q[k] == RQ_FORWARD)
            || forward_drop_here);

    always_comb begin
      state_next[k] = state_q[k];
      unique case (state_q[k])
        RQ_FREE: begin
          if (insert_onehot[k]) begin
            if (phy_queue_failed_i) begin
              state_next[k] = RQ_POISON;
            end else begin
              state_next[k] = wq_rq_hit_i ? RQ_FORWARD : RQ_DRAM;
            end
          end
        end
        RQ_DRAM: begin
          if (issue_here) begin
            state_next[k] = RQ_ISSUED;
          end else if (failed_settled_i) begin
            state_next[k] = RQ_POISON;
          end
        end
        // The return slot of an issued read answers for it once failed
        RQ_ISSUED: begin
          if (retire_here || failed_settled_i) begin
            state_next[k] = RQ_RELEASE;
          end
        end
        RQ_FORWARD: begin
          if (forward_grant[k] && forward_launch) begin
            state_next[k] = RQ_FORWARD_SENT;
          end else if (failed_settled_i) begin
            state_next[k] = RQ_POISON;
          end
        end
        RQ_POISON: begin
          if (poison_grant[k] && poison_load) begin
            state_next[k] = RQ_RELEASE;
          end
        end
        RQ_FORWARD_SENT: begin
          if (forward_done_here) begin
            state_next[k] = RQ_RELEASE;
          end else if (forward_drop_here) begin
            state_next[k] = RQ_POISON;
          end
        end
        RQ_RELEASE: begin
          if (release_grant[k]) begin
            state_next[k] = RQ_FREE;
          end
        end
        default: state_next[k] = RQ_FREE;
      endcase
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[k] <= RQ_FREE;
      end else if (state_next[k] != state_q[k]) begin
        state_q[k] <= state_next[k];
      end
    end

    // A DRAM read is ready from the cycle after its insert until its issue
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ready_q[k] <= 1'b0;
      end else if (insert_onehot[k] || issue_here || (ready_q[k] && failed_settled_i)) begin
        ready_q[k] <= insert_onehot[k] && !wq_rq_hit_i && !phy_queue_failed_i;
      end
    end

    // Counted on its write entry until its forward is done or it is unlinked
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        linked_q[k] <= 1'b0;
      end else if (insert_onehot[k] || forward_done_here || unlink_grant[k]) begin
        linked_q[k] <= insert_onehot[k] && wq_rq_hit_i;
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

    // The aged flag feeds the scheduler's oldest pick, so it comes from a flop.
    // An entry is taken by its insert and freed only by its release, and the
    // flop is loaded from those two, because the next state waits for the
    // PHY's late issue.
    logic occupied_next;
    logic aged_next;

    assign occupied_next = insert_onehot[k]
        || ((state_q[k] != RQ_FREE) && !((state_q[k] == RQ_RELEASE) && release_grant[k]));
    assign aged_next = occupied_next
        && (insert_onehot[k] ? (regs_queue_age_cap_i == '0) : (age_q[k] <= AGE_W'(1)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        aged_q[k] <= 1'b0;
      end else if (aged_q[k] != aged_next) begin
        aged_q[k] <= aged_next;
      end
    end

    always_ff @(posedge clk) begin
      if (insert_onehot[k]) begin
        host_q[k]   <= arb_queue_insert_i.host;
        tag_q[k]    <= arb_queue_insert_i.tag;
        addr_q[k]   <= arb_queue_insert_i.dram;
        source_q[k] <= wq_rq_hit_index_i;
      end
    end

    // The scheduler's bank lookup reads this copy, to keep it off the address.
    // It loads in every cycle that the entry is free, so it holds the inserted
    // bank from the insert on.
    always_ff @(posedge clk) begin
      if (free[k]) begin
        queue_sched_rd_bank_sel_o[k] <= NUM_BANKS'(1) << {arb_queue_insert_i.dram.bg,
                                                          arb_queue_insert_i.dram.bank};
      end
    end

    assign queue_sched_rd_cand_o[k] = '{
            ready: ready_q[k] && !failed_offer_q,
            aged: aged_q[k],
            host: host_q[k],
            dram: addr_q[k]
        };

    assign rq_wq_pending_o[k] = (state_q[k] == RQ_DRAM) || (state_q[k] == RQ_ISSUED);
    assign rq_wq_pending_match_o[k] = rq_wq_pending_o[k] && (addr_q[k] == wq_rq_compare_addr_i);
  end

  mch_age_matrix #(
      .N(QUEUE_DEPTH)
  ) u_age (
      .clk     (clk),
      .rst_n   (rst_n),
      .insert_i(insert_onehot),
      .remove_i(release_grant),
      .older_o (queue_sched_rd_older_o)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (read_insert != release_grant_valid) begin
      count_q <= read_insert ? count_q + (QIDX_W + 1)'(1) : count_q - (QIDX_W + 1)'(1);
    end
  end

  assign queue_sched_rd_count_o = count_q;

  // Return slot owner of a host read RD, in its issue cycle
  always_comb begin
    rq_rdp_ret_alloc_o          = '0;
    rq_rdp_ret_alloc_o.valid    = issue_rd;
    rq_rdp_ret_alloc_o.slot     = sched_queue_issue_i.ret_slot;
    rq_rdp_ret_alloc_o.kind     = RET_HOST_READ;
    rq_rdp_ret_alloc_o.host     = host_q[issue_index];
    rq_rdp_ret_alloc_o.tag      = tag_q[issue_index];
    rq_rdp_ret_alloc_o.rq_index = sched_queue_issue_i.index;
  end

  assign unused_fields = ^{arb_queue_insert_i.partial, arb_queue_insert_i.poison,
      phy_queue_retire_i.ret_slot, rdp_queue_fwd_done_i.wq_index};

endmodule
