// Age bound and single grant of the host arbiter at proof size
module mch_arbiter_age_props
  import mch_pkg::*;
#(
    parameter int NUM_HOSTS = 2,
    parameter int QUEUE_DEPTH = 2,
    parameter int SLOTS_USED = 2,
    parameter int RELEASE_BOUND = 2,
    parameter int AGE_BOUND = 11,
    localparam int NUM_ENTRIES = INGRESS_SLOTS,
    localparam int HOST_INDEX_W = (NUM_HOSTS > 1) ? $clog2(NUM_HOSTS) : 1,
    localparam int FREE_W = QIDX_W + 1,
    localparam int POOL_W = $clog2(NODATA_POOL + 1),
    localparam int DEFICIT_W = 9
) (
    input logic clk,
    input logic rst_n,

    input logic [SLOT_W-1:0] watched_slot_i,

    // Ports of the arbiter
    input mch_arb_cfg_t                             regs_arb_cfg_i,
    input mch_ingress_new_t                         ingress_arb_new_i,
    input mch_slot_sel_t                            arb_ingress_grant_o,
    input mch_release_t     [SUBCH_PER_CHANNEL-1:0] sub_arb_release_i,
    input logic             [SUBCH_PER_CHANNEL-1:0] sub_arb_wr_block_i,
    input logic                                     arb_rsp_cpl_valid_o,
    input logic                                     rsp_arb_cpl_release_i,

    // Arbiter state, for the induction
    input logic [NUM_ENTRIES-1:0] entry_valid_q,
    input logic [NUM_ENTRIES-1:0] order_valid_q,
    input logic [NUM_ENTRIES-1:0][HOST_INDEX_W-1:0] entry_host_q,
    input logic [NUM_ENTRIES-1:0] entry_subch_q,
    input logic [NUM_ENTRIES-1:0] entry_write_q,
    input logic [NUM_ENTRIES-1:0][AGE_W-1:0] entry_age_left_q,
    input logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] entry_older,
    input logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] entry_same_host,
    input logic [SUBCH_PER_CHANNEL-1:0][1:0][FREE_W-1:0] queue_free_q,
    input logic [NUM_HOSTS-1:0][SUBCH_PER_CHANNEL-1:0][1:0][CREDIT_W-1:0] host_held_q,
    input logic [POOL_W-1:0] pool_free_q,
    input mch_release_t [SUBCH_PER_CHANNEL-1:0] release_q,
    input logic completion_release_q,
    input logic [NUM_ENTRIES-1:0] sent_q,
    input logic sent_valid_q,
    input logic sent_write_q,
    input logic last_valid_q,
    input logic [HOST_INDEX_W-1:0] last_host_q,
    input logic last_subch_q,
    input logic last_write_q,
    input logic [SUBCH_PER_CHANNEL*2-1:0][NUM_HOSTS-1:0][DEFICIT_W-1:0] deficit_q,
    input logic read_valid_q,
    input logic read_write_q,
    input logic insert_valid_q,
    input logic insert_write_q
);

  localparam int KINDS = 2;
  localparam int HELD_W = $clog2(QUEUE_DEPTH + 1);
  localparam int RELEASE_W = $clog2(RELEASE_BOUND + 1);
  localparam int WAITED_W = $clog2(AGE_BOUND + 2) + 2;
  localparam logic [RELEASE_W-1:0] RELEASE_LAST = RELEASE_W'(RELEASE_BOUND - 1);
  localparam logic [WAITED_W-1:0] WAITED_TOP = '1;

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

  // Requests of port 0 that this arbiter keeps, and its grants
  mch_ingress_new_t new_request;
  mch_slot_sel_t    grant;
  logic             kept;

  assign new_request = ingress_arb_new_i;
  assign grant = arb_ingress_grant_o;
  assign kept = new_request.valid && (new_request.channel == 1'b0);

  // Waiting slots, their attributes and their arrival order
  logic [SLOTS_USED-1:0]                   slot_inserted;
  logic [SLOTS_USED-1:0]                   slot_removed;
  logic [SLOTS_USED-1:0]                   occupied_q;
  logic [SLOTS_USED-1:0]                   slot_waiting;
  logic [SLOTS_USED-1:0][HOST_INDEX_W-1:0] slot_host_q;
  logic [SLOTS_USED-1:0]                   slot_subch_q;
  logic [SLOTS_USED-1:0]                   slot_write_q;
  logic [SLOTS_USED-1:0][  SLOTS_USED-1:0] slot_older_q;

  for (genvar slot = 0; slot < SLOTS_USED; slot++) begin : g_slot
    assign slot_inserted[slot] = kept && (new_request.slot == SLOT_W'(slot));
    assign slot_removed[slot]  = grant.valid && (grant.slot == SLOT_W'(slot));

    // The arbiter drops an entry in the select cycle, one before the grant
    // reaches the ingress
    assign slot_waiting[slot]  = occupied_q[slot] && !slot_removed[slot];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        occupied_q[slot] <= 1'b0;
      end else if (slot_inserted[slot] || slot_removed[slot]) begin
        occupied_q[slot] <= slot_inserted[slot];
      end
    end

    // A new request is younger than every request still waiting
    for (genvar other = 0; other < SLOTS_USED; other++) begin : g_order
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_older_q[slot][other] <= 1'b0;
        end else if (slot_inserted[slot] || slot_inserted[other]) begin
          slot_older_q[slot][other] <= slot_inserted[slot] && occupied_q[other]
                                       && !slot_removed[other];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_host_q[slot]  <= '0;
        slot_subch_q[slot] <= 1'b0;
        slot_write_q[slot] <= 1'b0;
      end else if (slot_inserted[slot]) begin
        slot_host_q[slot]  <= new_request.host[HOST_INDEX_W-1:0];
        slot_subch_q[slot] <= new_request.subch;
        slot_write_q[slot] <= new_request.is_write;
      end
    end
  end

  // The watched slot is any one slot, chosen in the first cycle
  logic [SLOT_W-1:0] watched_slot_q;

  always_ff @(posedge clk) begin
    if (!started_q) begin
      watched_slot_q <= watched_slot_i;
    end
  end

  logic                watched_inserted;
  logic                watched_granted;
  logic                watched_waiting_q;
  logic [WAITED_W-1:0] watched_waited_q;

  assign watched_inserted = kept && (new_request.slot == watched_slot_q);
  assign watched_granted  = grant.valid && (grant.slot == watched_slot_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watched_waiting_q <= 1'b0;
      watched_waited_q  <= '0;
    end else if (watched_inserted) begin
      watched_waiting_q <= 1'b1;
      watched_waited_q  <= WAITED_W'(1);
    end else if (watched_granted) begin
      watched_waiting_q <= 1'b0;
      watched_waited_q  <= '0;
    end else if (watched_waiting_q && (watched_waited_q != WAITED_TOP)) begin
      watched_waited_q <= watched_waited_q + WAITED_W'(1);
    end
  end

  // Attributes of the granted slot
  logic [HOST_INDEX_W-1:0] grant_host;
  logic                    grant_subch;
  logic                    grant_write;

  always_comb begin
    grant_host  = '0;
    grant_subch = 1'b0;
    grant_write = 1'b0;
    for (int slot = 0; slot < SLOTS_USED; slot++) begin
      if (grant.slot == SLOT_W'(slot)) begin
        grant_host  = slot_host_q[slot];
        grant_subch = slot_subch_q[slot];
        grant_write = slot_write_q[slot];
      end
    end
  end

  // Environment: the ingress fills only free slots of the first few, the
  // configuration holds still and every host may hold at least one entry
  mch_arb_cfg_t                         config_previous_q;
  logic         [SUBCH_PER_CHANNEL-1:0] block_previous_q;
  logic                                 configured_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      config_previous_q <= '0;
      block_previous_q  <= '0;
      configured_q      <= 1'b0;
    end else begin
      config_previous_q <= regs_arb_cfg_i;
      block_previous_q  <= sub_arb_wr_block_i;
      configured_q      <= 1'b1;
    end
  end

  insert_into_free_slot :
  assume property (@(posedge clk) disable iff (!rst_n)
    !kept || ((new_request.slot < SLOT_W'(SLOTS_USED)) && !occupied_q[new_request.slot]));

  host_in_range :
  assume property (@(posedge clk) disable iff (!rst_n)
    !new_request.valid || (new_request.host < HOST_W'(NUM_HOSTS)));

  configuration_stable :
  assume property (@(posedge clk) disable iff (!rst_n)
    !configured_q || (regs_arb_cfg_i == config_previous_q));

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_cap
    cap_at_least_one :
    assume property (@(posedge clk) disable iff (!rst_n)
      (regs_arb_cfg_i.cap_rd[h] != '0) && (regs_arb_cfg_i.cap_wr[h] != '0));
  end

  // Environment: a merge write-back blocks writes for single cycles
  for (genvar s = 0; s < SUBCH_PER_CHANNEL; s++) begin : g_block
    write_block_single :
    assume property (@(posedge clk) disable iff (!rst_n)
      !(sub_arb_wr_block_i[s] && block_previous_q[s]));
  end

  // Environment: the subchannels release what they hold within RELEASE_BOUND
  // cycles per host and kind
  logic [NUM_HOSTS-1:0][SUBCH_PER_CHANNEL-1:0][KINDS-1:0][HELD_W-1:0] held_q;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    for (genvar s = 0; s < SUBCH_PER_CHANNEL; s++) begin : g_subch
      for (genvar k = 0; k < KINDS; k++) begin : g_kind
        logic                 taken;
        logic                 returned;
        logic                 pending;
        logic [RELEASE_W-1:0] release_wait_q;

        assign taken = grant.valid && (grant_host == HOST_INDEX_W'(h)) && (grant_subch == 1'(s))
                       && (grant_write == 1'(k));
        assign returned = (k == 0) ?
            sub_arb_release_i[s].rd_valid && (sub_arb_release_i[s].rd_host == HOST_W'(h)) :
            sub_arb_release_i[s].wr_valid && (sub_arb_release_i[s].wr_host == HOST_W'(h));
        assign pending = (k == 0) ?
            release_q[s].rd_valid && (release_q[s].rd_host == HOST_W'(h)) :
            release_q[s].wr_valid && (release_q[s].wr_host == HOST_W'(h));

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            held_q[h][s][k] <= '0;
          end else if (taken != returned) begin
            held_q[h][s][k] <= taken ? held_q[h][s][k] + HELD_W'(1) : held_q[h][s][k] - HELD_W'(1);
          end
        end

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            release_wait_q <= '0;
          end else if (returned || (held_q[h][s][k] == '0)) begin
            release_wait_q <= '0;
          end else begin
            release_wait_q <= release_wait_q + RELEASE_W'(1);
          end
        end

        release_of_held :
        assume property (@(posedge clk) disable iff (!rst_n) !returned || (held_q[h][s][k] != '0));

        release_in_time :
        assume property (@(posedge clk) disable iff (!rst_n)
          returned || (held_q[h][s][k] == '0) || (release_wait_q < RELEASE_LAST));

        // The arbiter counts a grant one cycle before it is sent and a
        // release one cycle after it arrives
        held_matches :
        assert property (@(posedge clk) disable iff (!rst_n)
          (held_q[h][s][k] <= HELD_W'(QUEUE_DEPTH))
          && (host_held_q[h][s][k]
              == CREDIT_W'(held_q[h][s][k]) + CREDIT_W'(pending) + CREDIT_W'(taken)));
      end
    end
  end

  for (genvar s = 0; s < SUBCH_PER_CHANNEL; s++) begin : g_queue
    release_host_in_range :
    assume property (@(posedge clk) disable iff (!rst_n)
      (!sub_arb_release_i[s].rd_valid || (sub_arb_release_i[s].rd_host < HOST_W'(NUM_HOSTS)))
      && (!sub_arb_release_i[s].wr_valid || (sub_arb_release_i[s].wr_host < HOST_W'(NUM_HOSTS))));

    for (genvar k = 0; k < KINDS; k++) begin : g_kind
      logic [FREE_W-1:0] taken_total;

      always_comb begin
        taken_total = (k == 0) ? FREE_W'(release_q[s].rd_valid) : FREE_W'(release_q[s].wr_valid);
        taken_total = taken_total
                      + FREE_W'(grant.valid && (grant_subch == 1'(s)) && (grant_write == 1'(k)));
        for (int h = 0; h < NUM_HOSTS; h++) begin
          taken_total = taken_total + FREE_W'(held_q[h][s][k]);
        end
      end

      free_matches :
      assert property (@(posedge clk) disable iff (!rst_n)
        {1'b0, queue_free_q[s][k]} + {1'b0, taken_total}
        == (FREE_W + 1)'((k == 0) ? QUEUE_DEPTH : QUEUE_DEPTH - 1));
    end
  end

  // Environment: the response unit frees completion places within
  // RELEASE_BOUND cycles
  logic [   POOL_W-1:0] completions_q;
  logic [RELEASE_W-1:0] completion_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      completions_q <= '0;
    end else if (arb_rsp_cpl_valid_o != rsp_arb_cpl_release_i) begin
      completions_q <= arb_rsp_cpl_valid_o ? completions_q + POOL_W'(1) : completions_q - POOL_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      completion_wait_q <= '0;
    end else if (rsp_arb_cpl_release_i || (completions_q == '0)) begin
      completion_wait_q <= '0;
    end else begin
      completion_wait_q <= completion_wait_q + RELEASE_W'(1);
    end
  end

  completion_release_of_held :
  assume property (@(posedge clk) disable iff (!rst_n)
    !rsp_arb_cpl_release_i || (completions_q != '0));

  completion_release_in_time :
  assume property (@(posedge clk) disable iff (!rst_n)
    rsp_arb_cpl_release_i || (completions_q == '0) || (completion_wait_q < RELEASE_LAST));

  pool_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    {2'b0, pool_free_q} + {2'b0, completions_q} + (POOL_W + 2)'(sent_valid_q && sent_write_q)
    + (POOL_W + 2)'(read_valid_q && read_write_q)
    + (POOL_W + 2)'(insert_valid_q && insert_write_q) + (POOL_W + 2)'(completion_release_q)
    == (POOL_W + 2)'(NODATA_POOL));

  // Entries mirror the waiting slots
  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_entry
    if (e < SLOTS_USED) begin : g_used
      entry_matches :
      assert property (@(posedge clk) disable iff (!rst_n)
        (entry_valid_q[e] == slot_waiting[e]) && (order_valid_q[e] == slot_waiting[e])
        && (sent_q[e] == slot_removed[e])
        && (!slot_waiting[e] || ((entry_host_q[e] == slot_host_q[e])
                               && (entry_subch_q[e] == slot_subch_q[e])
                               && (entry_write_q[e] == slot_write_q[e])
                               && (entry_age_left_q[e] <= regs_arb_cfg_i.age_limit))));

      for (genvar j = 0; j < SLOTS_USED; j++) begin : g_pair
        if (j != e) begin : g_other
          order_matches :
          assert property (@(posedge clk) disable iff (!rst_n)
            entry_older[e][j] == (slot_waiting[e] && slot_waiting[j] && slot_older_q[e][j]));

          host_pair_matches :
          assert property (@(posedge clk) disable iff (!rst_n)
            !(slot_waiting[e] && slot_waiting[j])
            || (entry_same_host[e][j] == (slot_host_q[e] == slot_host_q[j])));
        end
      end
    end else begin : g_unused
      entry_unused :
      assert property (@(posedge clk) disable iff (!rst_n)
        !entry_valid_q[e] && !order_valid_q[e] && !sent_q[e]);
    end
  end

  // The registered grant and the select's record of it
  sent_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((sent_q & (sent_q - NUM_ENTRIES'(1))) == '0) && (sent_valid_q == grant.valid) && (last_valid_q == grant.valid)
    && (!grant.valid || ((sent_write_q == grant_write) && (last_write_q == grant_write)
                         && (last_host_q == grant_host) && (last_subch_q == grant_subch))));

  // A turn carries at most one quantum over, so a deficit stays below two
  // quanta (a quantum of zero counts as one)
  for (genvar q = 0; q < SUBCH_PER_CHANNEL * 2; q++) begin : g_deficit_queue
    for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_deficit_host
      logic [DEFICIT_W-1:0] quantum;

      assign quantum = (regs_arb_cfg_i.quantum[h] == '0) ? DEFICIT_W'(1)
                                                          : DEFICIT_W'(regs_arb_cfg_i.quantum[h]);

      deficit_within_two_quanta :
      assert property (@(posedge clk) disable iff (!rst_n)
        !configured_q || (deficit_q[q][h] < quantum + quantum));
    end
  end

  // Grants
  grant_of_waiting_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    !grant.valid || ((grant.slot < SLOT_W'(SLOTS_USED)) && occupied_q[grant.slot]));

  // The watched request waits exactly while its slot is occupied
  watched_matches_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    (watched_slot_q < SLOT_W'(SLOTS_USED)) ? (watched_waiting_q == occupied_q[watched_slot_q])
                                           : !watched_waiting_q);

`ifdef ARBITER_AGE_BOUND
  // Age bound
  granted_within_age_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    !watched_waiting_q
    || (watched_waited_q <= WAITED_W'(regs_arb_cfg_i.age_limit) + WAITED_W'(AGE_BOUND)));
`endif

  // Reachability
  aged_grant :
  cover property (@(posedge clk) disable iff (!rst_n)
    watched_granted && (watched_waited_q > WAITED_W'(regs_arb_cfg_i.age_limit) + WAITED_W'(1)));

  longest_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
    watched_granted
    && (watched_waited_q == WAITED_W'(regs_arb_cfg_i.age_limit) + WAITED_W'(AGE_BOUND)));

endmodule
