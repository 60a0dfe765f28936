// Checker for mch_read_queue
module mch_read_queue_chk
  import mch_pkg::*;
#(
    parameter  int QUEUE_DEPTH = 32,
    localparam int INDEX_W     = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   phy_queue_failed_i,
    input logic                                   failed_settled_i,
    input logic                                   failed_settled_q,
    input logic            [QUEUE_DEPTH-1:0]      forward_eligible,
    input logic            [QUEUE_DEPTH-1:0]      linked_q,
    input logic                                   queue_rdp_poison_valid_o,
    input logic                                   rdp_queue_poison_ready_i,
    input logic            [     HOST_W-1:0]      queue_rdp_poison_host_o,
    input logic            [      TAG_W-1:0]      queue_rdp_poison_tag_o,
    input mch_wbuf_idx_t                          rq_wq_unlink_o,
    input logic            [QUEUE_DEPTH-1:0]      unlink_grant,
    input logic            [QUEUE_DEPTH-1:0]      unlink_eligible,
    input logic                                   unlink_grant_valid,
    input logic            [QUEUE_DEPTH-1:0]      poison_grant,
    input logic            [QUEUE_DEPTH-1:0]      poison_eligible,
    input logic                                   poison_grant_valid,
    input logic                                   poison_load,
    input mch_sched_cand_t [QUEUE_DEPTH-1:0]      queue_sched_rd_cand_o,
    input mch_col_issue_t                         sched_queue_issue_i,
    input mch_fwd_done_t                          rdp_queue_fwd_done_i,
    input logic            [QUEUE_DEPTH-1:0]      wq_rq_full_i,
    input logic                                   wq_rq_hit_i,
    input mch_fwd_req_t                           queue_rdp_fwd_req_o,
    input logic                                   rdp_queue_fwd_ready_i,
    input mch_ret_alloc_t                         rq_rdp_ret_alloc_o,
    input logic                                   rq_arb_release_valid_o,
    input logic            [     HOST_W-1:0]      rq_arb_release_host_o,
    input mch_insert_t                            arb_queue_insert_i,
    input logic            [     HOST_W-1:0]      host_q                  [QUEUE_DEPTH],
    input logic            [      TAG_W-1:0]      tag_q                   [QUEUE_DEPTH],
    input logic            [       QIDX_W:0]      queue_sched_rd_count_o,
    input logic            [QUEUE_DEPTH-1:0][2:0] state_q,
    input logic            [QUEUE_DEPTH-1:0]      ready_q,
    input logic            [      AGE_W-1:0]      age_q                   [QUEUE_DEPTH],
    input logic            [QUEUE_DEPTH-1:0]      aged_q,
    input logic            [QUEUE_DEPTH-1:0]      free,
    input logic            [     QIDX_W-1:0]      source_q                [QUEUE_DEPTH],
    input logic                                   read_insert,
    input logic            [QUEUE_DEPTH-1:0]      insert_onehot,
    input logic                                   issue_rd,
    input logic                                   retire_rd,
    input logic            [    INDEX_W-1:0]      issue_index,
    input logic            [    INDEX_W-1:0]      retire_index,
    input logic            [    INDEX_W-1:0]      forward_done_index,
    input logic            [QUEUE_DEPTH-1:0]      release_grant,
    input logic                                   release_grant_valid,
    input logic                                   forward_grant_valid,
    input logic            [    INDEX_W-1:0]      forward_grant_index,
    input logic                                   forward_launch
);

  // Encodings of the queue's entry states
  localparam logic [2:0] RQ_FREE = 3'd0;
  localparam logic [2:0] RQ_DRAM = 3'd1;
  localparam logic [2:0] RQ_ISSUED = 3'd2;
  localparam logic [2:0] RQ_FORWARD = 3'd3;
  localparam logic [2:0] RQ_FORWARD_SENT = 3'd4;
  localparam logic [2:0] RQ_RELEASE = 3'd5;
  localparam logic [2:0] RQ_POISON = 3'd6;

  logic [QIDX_W:0] valid_entries;
  logic [QUEUE_DEPTH-1:0] ready_of_cand;

  // Indices of the one-hot grants, which the queue itself never encodes
  logic [INDEX_W-1:0] unlink_grant_index;
  logic [INDEX_W-1:0] poison_grant_index;

  always_comb begin
    unlink_grant_index = '0;
    poison_grant_index = '0;
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      if (unlink_grant[k]) begin
        unlink_grant_index = INDEX_W'(k);
      end
      if (poison_grant[k]) begin
        poison_grant_index = INDEX_W'(k);
      end
    end
  end

  for (genvar k = 0; k < QUEUE_DEPTH; k++) begin : g_ready_of_cand
    assign ready_of_cand[k] = queue_sched_rd_cand_o[k].ready;
  end

  always_comb begin
    valid_entries = '0;
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      valid_entries = valid_entries + (QIDX_W + 1)'(state_q[k] != RQ_FREE);
    end
  end

  // Inserts and entry count
  insert_has_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) read_insert |-> $onehot(
      insert_onehot
  ) && (insert_onehot & ~free) == '0);

  count_matches_entries_a :
  assert property (@(posedge clk) disable iff (!rst_n) queue_sched_rd_count_o == valid_entries);

  // Issue and retire
  issued_entry_was_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_rd |-> ready_q[issue_index] && (state_q[issue_index] == RQ_DRAM));

  ret_alloc_with_issue_a :
  assert property (@(posedge clk) disable iff (!rst_n) rq_rdp_ret_alloc_o.valid == issue_rd);

  ret_alloc_names_read_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_rd |-> rq_rdp_ret_alloc_o.kind == RET_HOST_READ
                 && rq_rdp_ret_alloc_o.slot == sched_queue_issue_i.ret_slot
                 && rq_rdp_ret_alloc_o.rq_index == sched_queue_issue_i.index);

  retire_of_issued_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    retire_rd |-> state_q[retire_index] == RQ_ISSUED);

  for (genvar k = 0; k < QUEUE_DEPTH; k++) begin : g_entry
    ready_only_when_dram_a :
    assert property (@(posedge clk) disable iff (!rst_n) ready_q[k] |-> state_q[k] == RQ_DRAM);

    ready_holds_until_issue_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      ready_q[k] && !(issue_rd && (issue_index == INDEX_W'(k))) && !failed_settled_i
      |=> ready_q[k]);

    dram_read_is_ready_a :
    assert property (@(posedge clk) disable iff (!rst_n) state_q[k] == RQ_DRAM |-> ready_q[k]);

    state_legal_a :
    assert property (@(posedge clk) disable iff (!rst_n) state_q[k] <= RQ_POISON);

    // A failed subchannel answers every read that is not forwarding
    failed_leaves_no_dram_read_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      failed_settled_i |=> (state_q[k] != RQ_DRAM) && (state_q[k] != RQ_ISSUED)
                           && (state_q[k] != RQ_FORWARD));

    poison_only_when_failed_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      state_q[k] == RQ_POISON |-> phy_queue_failed_i);

    // A read gives up its count on a write entry before its POISON answer
    unlink_of_linked_read_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      unlink_grant[k] |-> (state_q[k] == RQ_POISON) && linked_q[k]);

    poison_of_unlinked_read_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      (poison_grant[k] && poison_load) |-> (state_q[k] == RQ_POISON) && !linked_q[k]);

    linked_only_while_waiting_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      linked_q[k] |-> (state_q[k] == RQ_FORWARD) || (state_q[k] == RQ_FORWARD_SENT)
                      || (state_q[k] == RQ_POISON));

    // A forwarded read counts on its write entry until its forward is done
    forward_linked_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      (state_q[k] == RQ_FORWARD) || (state_q[k] == RQ_FORWARD_SENT) |-> linked_q[k]);

    // The release queue is round robin, so a pending release waits at most
    // one turn of it
    release_within_a_turn_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      state_q[k] == RQ_RELEASE |-> ##[0:QUEUE_DEPTH] release_grant[k]);
  end

  // Forwards
  forward_request_holds_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_rdp_fwd_req_o.valid && !rdp_queue_fwd_ready_i && !failed_settled_q |=> $stable(
      queue_rdp_fwd_req_o
  ));

  // A forward that the read path has not accepted by the settle cycle is
  // taken back in the next one, and its read goes to POISON still counting
  // on its write entry
  logic [INDEX_W-1:0] dropped_index_q;

  always_ff @(posedge clk) begin
    dropped_index_q <= queue_rdp_fwd_req_o.rq_index[INDEX_W-1:0];
  end

  settled_flag_follows_a :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> failed_settled_q == $past(
      failed_settled_i
  ));

  failed_accepts_no_forward_a :
  assert property (@(posedge clk) disable iff (!rst_n) failed_settled_q |-> !rdp_queue_fwd_ready_i);

  failed_takes_forward_back_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    failed_settled_q |=> !queue_rdp_fwd_req_o.valid);

  dropped_forward_poisoned_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    failed_settled_q && queue_rdp_fwd_req_o.valid
    |=> (state_q[dropped_index_q] == RQ_POISON) && linked_q[dropped_index_q]);

  forward_request_of_sent_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_rdp_fwd_req_o.valid |->
      state_q[queue_rdp_fwd_req_o.rq_index[INDEX_W-1:0]] == RQ_FORWARD_SENT
      && source_q[queue_rdp_fwd_req_o.rq_index[INDEX_W-1:0]] == queue_rdp_fwd_req_o.wq_index);

  // The pick works from last cycle's eligible entries, so a forward it
  // launches must still be eligible now
  forward_launch_still_eligible_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    forward_grant_valid && forward_launch |-> forward_eligible[forward_grant_index]);

  forward_source_full_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_rdp_fwd_req_o.valid |-> wq_rq_full_i[queue_rdp_fwd_req_o.wq_index[INDEX_W-1:0]]);

  forward_done_of_sent_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rdp_queue_fwd_done_i.valid |->
      state_q[forward_done_index] == RQ_FORWARD_SENT
      && source_q[forward_done_index] == rdp_queue_fwd_done_i.wq_index
      && !(queue_rdp_fwd_req_o.valid
           && queue_rdp_fwd_req_o.rq_index == rdp_queue_fwd_done_i.rq_index));

  // Failed subchannel
  // Candidates are masked from the cycle after the failure, while the
  // recovery holds the scheduler
  failed_offers_nothing_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_queue_failed_i |-> forward_eligible == '0 && (!(|ready_of_cand) || !$past(
      phy_queue_failed_i
  )));

  poison_request_holds_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_rdp_poison_valid_o && !rdp_queue_poison_ready_i
    |=> queue_rdp_poison_valid_o && $stable(
      queue_rdp_poison_host_o
  ) && $stable(
      queue_rdp_poison_tag_o
  ));

  // The queues act on a failure eight cycles after it
  settled_eight_after_failure_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    failed_settled_i == (phy_queue_failed_i && $past(
      phy_queue_failed_i, 8
  )));

  poison_answer_follows_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) queue_rdp_poison_valid_o == $past(
      (poison_grant_valid && poison_load) || (queue_rdp_poison_valid_o && !rdp_queue_poison_ready_i)
  ));

  // Host, tag and source of the last grants, kept in flops because Verilator
  // takes no $past of an unpacked array element
  logic [HOST_W-1:0] poison_host_expected_q;
  logic [ TAG_W-1:0] poison_tag_expected_q;
  logic [QIDX_W-1:0] unlink_source_expected_q;

  always_ff @(posedge clk) begin
    if (poison_grant_valid && poison_load) begin
      poison_host_expected_q <= host_q[poison_grant_index];
      poison_tag_expected_q  <= tag_q[poison_grant_index];
    end
    if (unlink_grant_valid) begin
      unlink_source_expected_q <= source_q[unlink_grant_index];
    end
  end

  poison_answer_names_read_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (poison_grant_valid && poison_load) |=> (queue_rdp_poison_host_o == poison_host_expected_q)
                                             && (queue_rdp_poison_tag_o == poison_tag_expected_q));

  unlink_names_source_a :
  assert property (@(posedge clk) disable iff (!rst_n) (rq_wq_unlink_o.valid == $past(
      unlink_grant_valid
  )) && (!rq_wq_unlink_o.valid || (rq_wq_unlink_o.index == unlink_source_expected_q)));

  poison_and_unlink_when_failed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_rdp_poison_valid_o || rq_wq_unlink_o.valid |-> phy_queue_failed_i);

  // Releases
  one_release_per_cycle_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(release_grant));

  release_of_finished_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n) release_grant_valid |-> state_q[$clog2(
      release_grant
  )] == RQ_RELEASE);

  release_output_follows_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) rq_arb_release_valid_o == $past(
      release_grant_valid
  ));

  // Entries held per host, counted from the inserts and the reported releases
  localparam int HOSTS = 2 ** HOST_W;

  int unsigned outstanding_q[HOSTS];
  int unsigned held[HOSTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int h = 0; h < HOSTS; h++) begin
        outstanding_q[h] <= 0;
      end
    end else begin
      for (int h = 0; h < HOSTS; h++) begin
        outstanding_q[h] <= outstanding_q[h]
            + int'(read_insert && (arb_queue_insert_i.host == HOST_W'(h)))
            - int'(rq_arb_release_valid_o && (rq_arb_release_host_o == HOST_W'(h)));
      end
    end
  end

  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      held[h] = 0;
      for (int k = 0; k < QUEUE_DEPTH; k++) begin
        held[h] += int'((state_q[k] != RQ_FREE) && (host_q[k] == HOST_W'(h)));
      end
    end
  end

  // Host of the released entry, in a flop because Verilator takes no $past
  // of an unpacked array element
  logic [HOST_W-1:0] release_host_expected_q;

  always_ff @(posedge clk) begin
    if (release_grant_valid) begin
      release_host_expected_q <= host_q[$clog2(release_grant)];
    end
  end

  release_names_entry_host_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_grant_valid |=> rq_arb_release_host_o == release_host_expected_q);

  for (genvar h = 0; h < HOSTS; h++) begin : g_host
    held_matches_inserts_less_releases_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      outstanding_q[h] == held[h]
                          + int'(rq_arb_release_valid_o && (rq_arb_release_host_o == HOST_W'(h))));
  end

  insert_lands_a :
  assert property (@(posedge clk) disable iff (!rst_n) read_insert |=> state_q[$clog2(
      $past(insert_onehot)
  )] == ($past(
      phy_queue_failed_i
  ) ? RQ_POISON : $past(
      wq_rq_hit_i
  ) ? RQ_FORWARD : RQ_DRAM));

  // Indices sent to the read path and the write queue name entries within
  // the queue, which the checks above read only by their low bits
  indices_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!queue_rdp_fwd_req_o.valid
     || ((int'(queue_rdp_fwd_req_o.rq_index) < QUEUE_DEPTH)
         && (int'(queue_rdp_fwd_req_o.wq_index) < QUEUE_DEPTH)))
    && (!rq_wq_unlink_o.valid || (int'(rq_wq_unlink_o.index) < QUEUE_DEPTH)));

  for (genvar k = 0; k < QUEUE_DEPTH; k++) begin : g_source_range
    source_in_range_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      linked_q[k] |-> int'(source_q[k]) < QUEUE_DEPTH);
  end

  // POISON answers go to the reads in the order they were inserted, by a
  // count of inserts kept here apart from the queue's age matrix
  logic [31:0] insert_count_q;
  logic [31:0] inserted_at_q  [QUEUE_DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      insert_count_q <= '0;
    end else if (read_insert) begin
      insert_count_q <= insert_count_q + 32'd1;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      if (insert_onehot[k]) begin
        inserted_at_q[k] <= insert_count_q;
      end
    end
  end

  // A read still linked to a write entry counts here too, so no read passes
  // an older one while that one waits for its unlink
  logic poison_in_order;
  logic unlink_in_order;
  logic oldest_poison_linked;

  always_comb begin
    poison_in_order = 1'b1;
    unlink_in_order = 1'b1;
    oldest_poison_linked = 1'b0;
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      if ((state_q[k] == RQ_POISON) && (inserted_at_q[k] < inserted_at_q[poison_grant_index])) begin
        poison_in_order = 1'b0;
      end
      if (unlink_eligible[k] && (inserted_at_q[k] < inserted_at_q[unlink_grant_index])) begin
        unlink_in_order = 1'b0;
      end
    end
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      if (unlink_eligible[k]) begin
        logic older_found;
        older_found = 1'b0;
        for (int j = 0; j < QUEUE_DEPTH; j++) begin
          if ((state_q[j] == RQ_POISON) && (inserted_at_q[j] < inserted_at_q[k])) begin
            older_found = 1'b1;
          end
        end
        if (!older_found) begin
          oldest_poison_linked = 1'b1;
        end
      end
    end
  end

  poison_oldest_first_a :
  assert property (@(posedge clk) disable iff (!rst_n) poison_grant_valid |-> $onehot(
      poison_grant
  ) && poison_grant[poison_grant_index] && poison_in_order);

  unlink_oldest_first_a :
  assert property (@(posedge clk) disable iff (!rst_n) unlink_grant_valid |-> $onehot(
      unlink_grant
  ) && unlink_grant[unlink_grant_index] && unlink_in_order);

  // The age order names one oldest entry whenever a read waits, so the
  // answers stop only while the oldest POISON read gives up its count. A
  // read inserted after the failure joins the registered picks one cycle
  // after its insert.
  logic [QUEUE_DEPTH-1:0] inserted_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inserted_last_q <= '0;
    end else begin
      inserted_last_q <= insert_onehot;
    end
  end

  poison_pick_found_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (|(poison_eligible & ~inserted_last_q)) && !oldest_poison_linked |-> poison_grant_valid);

  // Reads inserted after the failure are never linked
  unlink_pick_found_a :
  assert property (@(posedge clk) disable iff (!rst_n) (|unlink_eligible) |-> unlink_grant_valid);

  // Every read is unlinked and answered at most once while it is held
  logic [QUEUE_DEPTH-1:0] unlinked_q;
  logic [QUEUE_DEPTH-1:0] answered_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unlinked_q <= '0;
      answered_q <= '0;
    end else begin
      unlinked_q <= (unlinked_q | unlink_grant) & ~insert_onehot;
      answered_q <= (answered_q | (poison_load ? poison_grant : '0)) & ~insert_onehot;
    end
  end

  // The aged flop follows the state and age
  for (genvar k = 0; k < QUEUE_DEPTH; k++) begin : g_aged
    aged_flag_follows_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      aged_q[k] == ((state_q[k] != RQ_FREE) && (age_q[k] == '0)));
  end

  unlink_granted_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) (unlink_grant & unlinked_q) == '0);

  poison_granted_once_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    poison_load |-> (poison_grant & answered_q) == '0);

endmodule

bind mch_read_queue mch_read_queue_chk #(.QUEUE_DEPTH(QUEUE_DEPTH)) u_chk (.*);
