// Checker for mch_write_queue
module mch_write_queue_chk
  import mch_pkg::*;
#(
    parameter  int QUEUE_DEPTH = 32,
    localparam int INDEX_W     = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1,
    localparam int COUNT_W     = QIDX_W + 1
) (
    input logic clk,
    input logic rst_n,
    input logic phy_queue_failed_i,
    input logic failed_settled_i,
    input mch_wbuf_idx_t rq_wq_unlink_i,
    input logic [QUEUE_DEPTH-1:0] drop_grant,
    input logic [QUEUE_DEPTH-1:0] drop_counted,
    input logic [QUEUE_DEPTH-1:0] merging,
    input logic [QUEUE_DEPTH-1:0] merge_dependent,
    input mch_col_issue_t sched_queue_issue_i,
    input mch_fwd_done_t rdp_queue_fwd_done_i,
    input mch_merge_done_t wrp_queue_merge_done_i,
    input logic wrp_queue_merge_ready_i,
    input mch_merge_req_t queue_wrp_merge_req_o,
    input mch_wbuf_idx_t queue_wrp_alloc_o,
    input mch_ret_alloc_t wq_rdp_ret_alloc_o,
    input logic wq_arb_release_valid_o,
    input logic [HOST_W-1:0] wq_arb_release_host_o,
    input mch_insert_t arb_queue_insert_i,
    input logic [HOST_W-1:0] host_q[QUEUE_DEPTH],
    input logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] queue_sched_wr_older_o,
    input logic [QIDX_W:0] queue_sched_wr_count_o,
    input logic [QUEUE_DEPTH-1:0][1:0] state_q,
    input logic [QUEUE_DEPTH-1:0][2:0] merge_q,
    input logic [QUEUE_DEPTH-1:0] tail_q,
    input logic [QUEUE_DEPTH-1:0] valid,
    input logic [QUEUE_DEPTH-1:0] blocking,
    input logic [QUEUE_DEPTH-1:0] wr_ready_q,
    input logic [QUEUE_DEPTH-1:0] mrd_ready_q,
    input logic [QUEUE_DEPTH-1:0] predecessor_wait_q,
    input logic [QIDX_W-1:0] predecessor_q[QUEUE_DEPTH],
    input logic [QUEUE_DEPTH-1:0] wait_read_q[QUEUE_DEPTH],
    input logic [COUNT_W-1:0] count_q[QUEUE_DEPTH],
    input mch_dram_addr_t addr_q[QUEUE_DEPTH],
    input logic scrub_cancelled_q,
    input logic host_insert,
    input logic queue_scrub_insert_ready_o,
    input logic queue_scrub_done_valid_o,
    input logic scrub_queue_result_valid_i,
    input logic scrub_drop,
    input logic scrub_alloc,
    input logic scrub_free,
    input logic scrub_queue_late_i,
    input logic queue_scrub_busy_o,
    input mch_sched_cand_t [QUEUE_DEPTH-1:0] queue_sched_wr_cand_o,
    input mch_sched_cand_t [QUEUE_DEPTH-1:0] queue_sched_mrd_cand_o,
    input logic host_write,
    input logic counts_on_tail,
    input logic [QUEUE_DEPTH-1:0] tail_hit,
    input logic [QUEUE_DEPTH-1:0] host_free,
    input logic issue_wr,
    input logic issue_mrd,
    input logic retire_wr,
    input logic [INDEX_W-1:0] issue_index,
    input logic [INDEX_W-1:0] retire_index,
    input logic [QUEUE_DEPTH-1:0] release_grant,
    input logic release_grant_valid,
    input logic [QUEUE_DEPTH-1:0] merge_eligible,
    input logic merge_grant_valid,
    input logic [INDEX_W-1:0] merge_grant_index,
    input logic merge_launch,
    input logic wq_host_idle_o,
    input logic [QUEUE_DEPTH-1:0] before_failure_q,
    input logic [QUEUE_DEPTH-1:0] release_request
);

  // Encodings of the queue's entry and merge states
  localparam logic [1:0] WQ_WAIT = 2'd1;
  localparam logic [1:0] WQ_ISSUED = 2'd2;
  localparam logic [1:0] WQ_RETIRED = 2'd3;
  localparam logic [2:0] MG_FULL = 3'd0;
  localparam logic [2:0] MG_WAIT_SOURCE = 3'd1;
  localparam logic [2:0] MG_REQUESTED = 3'd2;
  localparam logic [2:0] MG_MRD = 3'd3;
  localparam logic [2:0] MG_MRD_ISSUED = 3'd4;
  localparam int SCRUB = QUEUE_DEPTH - 1;

  logic [QIDX_W:0] valid_entries;
  logic            tails_unique;
  logic            older_blocking_write;

  always_comb begin
    valid_entries = '0;
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      valid_entries = valid_entries + (QIDX_W + 1)'(valid[k]);
    end
  end

  always_comb begin
    tails_unique = 1'b1;
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      for (int k = j + 1; k < QUEUE_DEPTH; k++) begin
        if (tail_q[j] && tail_q[k] && (addr_q[j] == addr_q[k])) begin
          tails_unique = 1'b0;
        end
      end
    end
  end

  // An older write of the same line that has not issued its WR, other than a
  // cancelled scrub, which never writes
  always_comb begin
    older_blocking_write = 1'b0;
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      if (queue_sched_wr_older_o[issue_index][j] && blocking[j]
          && (addr_q[j] == addr_q[issue_index]) && !((j == SCRUB) && scrub_cancelled_q)) begin
        older_blocking_write = 1'b1;
      end
    end
  end

  // Allocation and entry count
  alloc_is_free_host_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_wrp_alloc_o.valid |-> host_free[queue_wrp_alloc_o.index[INDEX_W-1:0]]);

  alloc_with_host_write_a :
  assert property (@(posedge clk) disable iff (!rst_n) queue_wrp_alloc_o.valid == host_write);

  count_matches_entries_a :
  assert property (@(posedge clk) disable iff (!rst_n) queue_sched_wr_count_o == valid_entries);

  host_idle_when_no_host_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    wq_host_idle_o == ((valid & ~(QUEUE_DEPTH'(1) << SCRUB)) == '0));

  one_tail_per_line_a :
  assert property (@(posedge clk) disable iff (!rst_n) tails_unique);

  // Issue and retire
  issued_wr_was_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_wr |-> wr_ready_q[issue_index] && (state_q[issue_index] == WQ_WAIT)
                 && (merge_q[issue_index] == MG_FULL));

  issued_mrd_was_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_mrd |-> mrd_ready_q[issue_index] && (merge_q[issue_index] == MG_MRD));

  wr_after_older_wr_a :
  assert property (@(posedge clk) disable iff (!rst_n) issue_wr |-> !older_blocking_write);

  wr_after_older_reads_a :
  assert property (@(posedge clk) disable iff (!rst_n) issue_wr |-> wait_read_q[issue_index] == '0);

  ret_alloc_with_issue_a :
  assert property (@(posedge clk) disable iff (!rst_n) wq_rdp_ret_alloc_o.valid == issue_mrd);

  ret_alloc_names_merge_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_mrd |-> wq_rdp_ret_alloc_o.kind == ((issue_index == INDEX_W'(SCRUB)) ? RET_SCRUB : RET_MERGE)
                  && wq_rdp_ret_alloc_o.slot == sched_queue_issue_i.ret_slot
                  && wq_rdp_ret_alloc_o.wq_index == sched_queue_issue_i.index);

  retire_of_issued_wr_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    retire_wr |-> state_q[retire_index] == WQ_ISSUED);

  // Merges
  merge_request_holds_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_wrp_merge_req_o.valid && !wrp_queue_merge_ready_i |=> $stable(
      queue_wrp_merge_req_o
  ));

  merge_request_consistent_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_wrp_merge_req_o.valid |->
      merge_q[queue_wrp_merge_req_o.dst_index[INDEX_W-1:0]] == MG_REQUESTED
      && predecessor_q[queue_wrp_merge_req_o.dst_index[INDEX_W-1:0]] == queue_wrp_merge_req_o.src_index
      && valid[queue_wrp_merge_req_o.src_index[INDEX_W-1:0]]
      && merge_q[queue_wrp_merge_req_o.src_index[INDEX_W-1:0]] == MG_FULL);

  // The pick works from last cycle's eligible entries, so a merge it
  // launches must still be eligible now
  merge_launch_still_eligible_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_grant_valid && merge_launch |-> merge_eligible[merge_grant_index]);

  // Entries whose merge RD was out when a failure dropped the merge. Their
  // line may still arrive, once, after the drop.
  logic [QUEUE_DEPTH-1:0] line_owed_q;
  logic                   dram_merge_done;
  logic [    INDEX_W-1:0] merge_done_index;

  assign dram_merge_done = wrp_queue_merge_done_i.valid && !wrp_queue_merge_done_i.src_is_buffer;
  assign merge_done_index = wrp_queue_merge_done_i.dst_index[INDEX_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_owed_q <= '0;
    end else begin
      for (int k = 0; k < QUEUE_DEPTH; k++) begin
        if (dram_merge_done && (merge_done_index == INDEX_W'(k))) begin
          line_owed_q[k] <= 1'b0;
        end else if (drop_grant[k] && (merge_q[k] == MG_MRD_ISSUED)) begin
          line_owed_q[k] <= 1'b1;
        end
      end
    end
  end

  merge_done_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    wrp_queue_merge_done_i.valid |->
      (wrp_queue_merge_done_i.src_is_buffer
       ? (merge_q[merge_done_index] == MG_REQUESTED
          && predecessor_q[merge_done_index] == wrp_queue_merge_done_i.src_index
          && !(queue_wrp_merge_req_o.valid
               && queue_wrp_merge_req_o.dst_index == wrp_queue_merge_done_i.dst_index))
       : (merge_q[merge_done_index] == MG_MRD_ISSUED) || line_owed_q[merge_done_index]));

  owed_line_only_when_failed_a :
  assert property (@(posedge clk) disable iff (!rst_n) (line_owed_q != '0) |-> failed_settled_i);

  forward_done_counted_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rdp_queue_fwd_done_i.valid |->
      valid[rdp_queue_fwd_done_i.wq_index[INDEX_W-1:0]]
      && count_q[rdp_queue_fwd_done_i.wq_index[INDEX_W-1:0]] != '0);

  // Entries
  for (genvar k = 0; k < QUEUE_DEPTH; k++) begin : g_entry
    logic [COUNT_W:0] decrements;
    logic [QUEUE_DEPTH-1:0] merges_from;

    for (genvar j = 0; j < QUEUE_DEPTH; j++) begin : g_merges_from
      assign merges_from[j] = merging[j] && (predecessor_q[j][INDEX_W-1:0] == INDEX_W'(k));
    end

    assign decrements =
        (COUNT_W + 1)'(rdp_queue_fwd_done_i.valid
                       && (rdp_queue_fwd_done_i.wq_index[INDEX_W-1:0] == INDEX_W'(k)))
        + (COUNT_W + 1)'(wrp_queue_merge_done_i.valid && wrp_queue_merge_done_i.src_is_buffer
                         && (wrp_queue_merge_done_i.src_index[INDEX_W-1:0] == INDEX_W'(k)))
        + (COUNT_W + 1)'(rq_wq_unlink_i.valid && (rq_wq_unlink_i.index[INDEX_W-1:0] == INDEX_W'(k)))
        + (COUNT_W + 1)'(drop_counted[k]);

    count_no_underflow_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      decrements <= (COUNT_W + 1)'(count_q[k]) + (COUNT_W + 1)'(counts_on_tail && tail_hit[k]));

    // No entry is freed or reused while a forward or merge counts on it
    free_entry_uncounted_a :
    assert property (@(posedge clk) disable iff (!rst_n) !valid[k] |-> count_q[k] == '0);

    release_when_uncounted_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      release_grant[k] |-> (count_q[k] == '0) && ((state_q[k] == WQ_RETIRED)
        || (failed_settled_i && (merge_q[k] == MG_FULL) && (state_q[k] != 2'd0))));

    // A merge is dropped only when no read counts on its entry
    drop_when_no_read_counts_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      drop_grant[k] |-> failed_settled_i && valid[k]
                        && (count_q[k] == COUNT_W'(merge_dependent[k]))
                        && ((merge_q[k] == MG_WAIT_SOURCE) || (merge_q[k] == MG_MRD)
                            || (merge_q[k] == MG_MRD_ISSUED)));

    // The drops of one cycle take at most one count from each entry
    one_merge_per_source_a :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(merges_from));

    tail_is_live_write_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      tail_q[k] |-> valid[k] && (state_q[k] != WQ_RETIRED));

    wr_ready_only_when_waiting_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      wr_ready_q[k] |-> (state_q[k] == WQ_WAIT) && (merge_q[k] == MG_FULL));

    mrd_ready_only_when_waiting_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      mrd_ready_q[k] |-> (state_q[k] == WQ_WAIT) && (merge_q[k] == MG_MRD));

    wr_ready_holds_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      wr_ready_q[k] && !(issue_wr && (issue_index == INDEX_W'(k))) && !failed_settled_i
      |=> wr_ready_q[k]);

    mrd_ready_holds_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      mrd_ready_q[k] && !(issue_mrd && (issue_index == INDEX_W'(k))) && !failed_settled_i
      |=> mrd_ready_q[k]);

    merge_state_legal_a :
    assert property (@(posedge clk) disable iff (!rst_n) merge_q[k] <= MG_MRD_ISSUED);

    wait_source_has_source_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      valid[k] && ((merge_q[k] == MG_WAIT_SOURCE) || (merge_q[k] == MG_REQUESTED)) |->
        valid[predecessor_q[k][INDEX_W-1:0]]
        && count_q[predecessor_q[k][INDEX_W-1:0]] != '0);

    if (k != SCRUB) begin : g_host
      release_within_a_turn_a :
      assert property (@(posedge clk) disable iff (!rst_n)
        (state_q[k] == WQ_RETIRED) && (count_q[k] == '0) |-> ##[0:QUEUE_DEPTH] release_grant[k]);
    end
  end

  // Inserts into a failed subchannel link to nothing
  failed_insert_unlinked_a :
  assert property (@(posedge clk) disable iff (!rst_n) phy_queue_failed_i |-> tail_hit == '0);

  // Failed subchannel frees every write entry within QUEUE_DEPTH + 16 cycles
  for (genvar k = 0; k < QUEUE_DEPTH; k++) begin : g_failed_free
    failed_entry_freed_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      (phy_queue_failed_i && valid[k]) |-> ##[0:QUEUE_DEPTH+16] !valid[k]);
  end

  // A write accepted from F on is freed within 16 cycles of its insert
  for (genvar k = 0; k < SCRUB; k++) begin : g_later_free
    later_write_freed_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      (host_write && phy_queue_failed_i && (queue_wrp_alloc_o.index[INDEX_W-1:0] == INDEX_W'(k)))
      |-> ##[1:16] !valid[k]);
  end

  // The arbiter returns a later write's entry itself, so it is never released
  later_write_never_released_a :
  assert property (@(posedge clk) disable iff (!rst_n) (release_grant & ~before_failure_q) == '0);

  before_failure_request_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    failed_settled_i && $past(failed_settled_i) |->
        (($past(release_request & before_failure_q & ~release_grant) & ~release_request) == '0));

  // Scrub entry
  scrub_offered_when_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_scrub_insert_ready_o == (!host_insert && !valid[SCRUB] && !phy_queue_failed_i));

  scrub_freed_when_done_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_free |-> valid[SCRUB]
                   && ((state_q[SCRUB] == WQ_RETIRED) || failed_settled_i
                       || (scrub_queue_result_valid_i && (merge_q[SCRUB] == MG_MRD_ISSUED))));

  scrub_done_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) queue_scrub_done_valid_o == $past(
      scrub_drop || scrub_free
  ));

  // Scrub busy from placement to release
  scrub_busy_after_alloc_a :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_alloc |=> queue_scrub_busy_o);

  scrub_busy_until_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_scrub_busy_o && !scrub_free |=> queue_scrub_busy_o);

  scrub_idle_until_alloc_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !queue_scrub_busy_o && !scrub_alloc |=> !queue_scrub_busy_o);

  scrub_busy_clear_at_done_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_scrub_done_valid_o |-> !queue_scrub_busy_o);

  scrub_late_aged_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_scrub_busy_o && scrub_queue_late_i
    |-> queue_sched_wr_cand_o[SCRUB].aged && queue_sched_mrd_cand_o[SCRUB].aged);

  scrub_never_tail_a :
  assert property (@(posedge clk) disable iff (!rst_n) !tail_q[SCRUB]);

  // Releases
  one_release_per_cycle_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(release_grant));

  scrub_never_released_to_arbiter_a :
  assert property (@(posedge clk) disable iff (!rst_n) !release_grant[SCRUB]);

  release_output_follows_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) wq_arb_release_valid_o == $past(
      release_grant_valid
  ));

  // Host entries held per host, counted from the inserts and the reported
  // releases. Writes inserted from F on are left out, as the arbiter counts
  // them back at their insert.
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
            + int'(host_write && !phy_queue_failed_i && (arb_queue_insert_i.host == HOST_W'(h)))
            - int'(wq_arb_release_valid_o && (wq_arb_release_host_o == HOST_W'(h)));
      end
    end
  end

  always_comb begin
    for (int h = 0; h < HOSTS; h++) begin
      held[h] = 0;
      for (int k = 0; k < QUEUE_DEPTH; k++) begin
        held[h] += int'((k != SCRUB) && valid[k] && before_failure_q[k] && (host_q[k] == HOST_W'(h)));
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
    release_grant_valid |=> wq_arb_release_host_o == release_host_expected_q);

  for (genvar h = 0; h < HOSTS; h++) begin : g_host
    held_matches_inserts_less_releases_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      outstanding_q[h] == held[h]
                          + int'(wq_arb_release_valid_o && (wq_arb_release_host_o == HOST_W'(h))));
  end

  predecessor_wait_only_when_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) (predecessor_wait_q & ~valid) == '0);

  // Merge indices name entries within the queue
  indices_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_wrp_merge_req_o.valid |-> (int'(queue_wrp_merge_req_o.dst_index) < QUEUE_DEPTH)
                                    && (int'(queue_wrp_merge_req_o.src_index) < QUEUE_DEPTH));

endmodule

bind mch_write_queue mch_write_queue_chk #(.QUEUE_DEPTH(QUEUE_DEPTH)) u_chk (.*);
