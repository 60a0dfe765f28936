// Age bound of the host arbiter at proof size
module mch_arbiter_age_props
  import mch_pkg::*;
#(
    parameter  int NUM_HOSTS    = 2,
    parameter  int QUEUE_DEPTH  = 4,
    parameter  int SLOTS        = 4,
    parameter  int SETTING_W    = 2,
    localparam int SLOT_USED_W  = $clog2(SLOTS),
    localparam int HOST_INDEX_W = (NUM_HOSTS > 1) ? $clog2(NUM_HOSTS) : 1,
    localparam int GROUPS       = 2 * NUM_HOSTS,
    localparam int GROUP_W      = $clog2(GROUPS),
    localparam int LIST_W       = $clog2(SLOTS + 1),
    localparam int QUEUES       = 2 * SUBCH_PER_CHANNEL,
    localparam int FREE_W       = QIDX_W + 1,
    localparam int POOL_W       = $clog2(NODATA_POOL + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_HOSTS-1:0][SETTING_W-1:0] cap_rd_i,
    input logic [NUM_HOSTS-1:0][SETTING_W-1:0] cap_wr_i,
    input logic [SETTING_W-1:0]                age_limit_i,

    input logic                    new_valid_i,
    input logic [ SLOT_USED_W-1:0] new_slot_i,
    input logic [HOST_INDEX_W-1:0] new_host_i,
    input logic                    new_subch_i,
    input logic                    new_write_i,
    input logic                    watch_i,

    input mch_slot_sel_t                         grant_i,
    input mch_release_t  [SUBCH_PER_CHANNEL-1:0] sub_arb_release_i,
    input logic          [SUBCH_PER_CHANNEL-1:0] sub_arb_wr_block_i,
    input logic          [SUBCH_PER_CHANNEL-1:0] sub_arb_block_i,
    input logic                                  rsp_arb_cpl_release_i,

    // Arbiter counts
    input logic [QUEUES-1:0][FREE_W-1:0]                                   queue_free_q,
    input logic [NUM_HOSTS-1:0][SUBCH_PER_CHANNEL-1:0][1:0][CREDIT_W-1:0] held_q,
    input logic [POOL_W-1:0]                                               pool_free_q,

    // Arbiter lists, slots and picks, for the induction invariants
    input logic [GROUPS-1:0][SLOT_USED_W-1:0] head_q,
    input logic [GROUPS-1:0][SLOT_USED_W-1:0] second_q,
    input logic [GROUPS-1:0][SLOT_USED_W-1:0] tail_q,
    input logic [GROUPS-1:0][     LIST_W-1:0] count_q,
    input logic [ SLOTS-1:0][SLOT_USED_W-1:0] next_q,
    input logic [ SLOTS-1:0]                  slot_write_q,
    input logic [ SLOTS-1:0][      AGE_W-1:0] age_left_q,
    input logic                               grant_valid_q,
    input logic [GROUP_W-1:0]                 grant_group_q,
    input logic [SLOT_USED_W-1:0]             grant_entry_q,
    input logic                               grant_write_q,
    input logic [GROUPS-1:0]                  grant_onehot_q,
    input logic [GROUPS-1:0]                  aged_last_q
);

  localparam int COUNT_W = 6;
  localparam int WAITED_W = SETTING_W + 1;
  localparam int LEFT_W = $clog2(GROUPS + (SLOTS - 1) * (GROUPS + 1) + 1);
  localparam logic [WAITED_W-1:0] WAITED_TOP = '1;

  // Reset in the first cycle, the solver may start anywhere
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // Waiting slots, their group, kind and place in the group's list
  logic [ SLOTS-1:0]                  waiting_q;
  logic [ SLOTS-1:0][    GROUP_W-1:0] group_q;
  logic [ SLOTS-1:0]                  write_q;
  logic [ SLOTS-1:0][SLOT_USED_W-1:0] place_q;
  logic [ SLOTS-1:0]                  granted;
  logic [ SLOTS-1:0]                  arrived;
  logic [GROUPS-1:0]                  group_granted;
  logic [GROUPS-1:0][     LIST_W-1:0] members;
  logic [GROUPS-1:0][     LIST_W-1:0] members_left;
  logic [GROUP_W-1:0]                 new_group;

  assign new_group = GROUP_W'({new_host_i, new_subch_i});

  for (genvar e = 0; e < SLOTS; e++) begin : g_granted
    assign granted[e] = grant_i.valid && (grant_i.slot == SLOT_W'(e));
    assign arrived[e] = new_valid_i && (new_slot_i == SLOT_USED_W'(e));
  end

  always_comb begin
    group_granted = '0;
    members = '0;
    members_left = '0;
    for (int e = 0; e < SLOTS; e++) begin
      if (granted[e]) begin
        group_granted[group_q[e]] = 1'b1;
      end
      if (waiting_q[e]) begin
        members[group_q[e]] = members[group_q[e]] + LIST_W'(1);
        if (!granted[e]) begin
          members_left[group_q[e]] = members_left[group_q[e]] + LIST_W'(1);
        end
      end
    end
  end

  for (genvar e = 0; e < SLOTS; e++) begin : g_slot
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        waiting_q[e] <= 1'b0;
        group_q[e]   <= '0;
        write_q[e]   <= 1'b0;
        place_q[e]   <= '0;
      end else if (arrived[e]) begin
        waiting_q[e] <= 1'b1;
        group_q[e]   <= new_group;
        write_q[e]   <= new_write_i;
        place_q[e]   <= SLOT_USED_W'(members_left[new_group]);
      end else if (granted[e]) begin
        waiting_q[e] <= 1'b0;
      end else if (group_granted[group_q[e]]) begin
        place_q[e] <= place_q[e] - SLOT_USED_W'(1);
      end
    end
  end

  // The ingress fills only free slots, of channel 0
  always_comb begin
    if (started_q && rst_n && new_valid_i) begin
      assume (!waiting_q[new_slot_i]);
    end
  end

  // Group lists
  for (genvar g = 0; g < GROUPS; g++) begin : g_list
    logic [SLOTS-1:0] at_head;
    logic [SLOTS-1:0] at_second;
    logic [SLOTS-1:0] at_tail;

    for (genvar e = 0; e < SLOTS; e++) begin : g_slot
      logic member;

      assign member       = waiting_q[e] && (group_q[e] == GROUP_W'(g));
      assign at_head[e]   = member && (place_q[e] == '0);
      assign at_second[e] = member && (place_q[e] == SLOT_USED_W'(1));
      assign at_tail[e]   = member && (LIST_W'(place_q[e]) + LIST_W'(1) == members[g]);
    end

    count_matches_a :
    assert property (@(posedge clk) disable iff (!rst_n) count_q[g] == members[g]);

    head_matches_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      (members[g] == '0) || at_head[head_q[g]]);

    second_matches_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      (members[g] < LIST_W'(2)) || at_second[second_q[g]]);

    tail_matches_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      (members[g] == '0) || at_tail[tail_q[g]]);
  end

  // Places run from 0 to the group's count less one, each taken once, and
  // each non-tail member links to the one behind it
  for (genvar e = 0; e < SLOTS; e++) begin : g_chain
    logic [GROUP_W-1:0]     group;
    logic [SLOT_USED_W-1:0] next;

    assign group = group_q[e];
    assign next  = next_q[e];

    place_below_count_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      !waiting_q[e] || (LIST_W'(place_q[e]) < members[group]));

    next_matches_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      !waiting_q[e] || (LIST_W'(place_q[e]) + LIST_W'(1) == members[group])
        || (waiting_q[next] && (group_q[next] == group)
            && (place_q[next] == place_q[e] + SLOT_USED_W'(1))));

    kind_matches_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      !waiting_q[e] || (slot_write_q[e] == write_q[e]));

    age_within_limit_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      age_left_q[e] <= AGE_W'(age_limit_i));

    for (genvar f = 0; f < SLOTS; f++) begin : g_other
      if (f != e) begin : g_pair
        place_unique_a :
        assert property (@(posedge clk) disable iff (!rst_n)
          !(waiting_q[e] && waiting_q[f] && (group_q[f] == group) && (place_q[f] == place_q[e])));

        // An older request of the group has no more age left to run
        age_follows_place_a :
        assert property (@(posedge clk) disable iff (!rst_n)
          !(waiting_q[e] && waiting_q[f] && (group_q[f] == group) && (place_q[f] < place_q[e]))
            || (age_left_q[f] <= age_left_q[e]));
      end
    end
  end

  // The grant names the head of its group
  logic [SLOT_USED_W-1:0] grant_slot;

  assign grant_slot = SLOT_USED_W'(grant_i.slot);

  grant_matches_pick_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (grant_i.valid == grant_valid_q) && (!grant_valid_q || (grant_slot == grant_entry_q)));

  grant_onehot_matches_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_onehot_q == (grant_valid_q ? (GROUPS'(1) << grant_group_q) : '0));

  grant_of_head_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !grant_valid_q || (waiting_q[grant_entry_q] && (place_q[grant_entry_q] == '0)
                       && (group_q[grant_entry_q] == grant_group_q)
                       && (write_q[grant_entry_q] == grant_write_q)));

  aged_last_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    $countones(aged_last_q) <= 1);

  // Entries the subchannels and the response unit hold, as the environment
  // sees them and as the arbiter counts them one cycle later
  logic [NUM_HOSTS-1:0][SUBCH_PER_CHANNEL-1:0][1:0][COUNT_W-1:0] env_held_q;
  logic [NUM_HOSTS-1:0][SUBCH_PER_CHANNEL-1:0][1:0][COUNT_W-1:0] ref_held_q;
  logic [COUNT_W-1:0]                                             env_pool_q;
  logic [COUNT_W-1:0]                                             ref_pool_q;
  mch_release_t [SUBCH_PER_CHANNEL-1:0]                           release_d_q;
  logic                                                           completion_release_d_q;
  logic [SUBCH_PER_CHANNEL-1:0]                                   write_block_d_q;
  logic [SUBCH_PER_CHANNEL-1:0]                                   block_d_q;
  logic [HOST_INDEX_W-1:0]                                        grant_host;
  logic                                                           grant_subch;
  logic                                                           grant_write;

  always_comb begin
    grant_host  = '0;
    grant_subch = 1'b0;
    grant_write = 1'b0;
    for (int e = 0; e < SLOTS; e++) begin
      if (granted[e]) begin
        grant_host  = HOST_INDEX_W'(group_q[e] >> 1);
        grant_subch = group_q[e][0];
        grant_write = write_q[e];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_d_q            <= '0;
      completion_release_d_q <= 1'b0;
      write_block_d_q        <= '0;
      block_d_q              <= '0;
    end else begin
      release_d_q            <= sub_arb_release_i;
      completion_release_d_q <= rsp_arb_cpl_release_i;
      write_block_d_q        <= sub_arb_wr_block_i;
      block_d_q              <= sub_arb_block_i;
    end
  end

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    for (genvar s = 0; s < SUBCH_PER_CHANNEL; s++) begin : g_subch
      for (genvar k = 0; k < 2; k++) begin : g_kind
        localparam int ENTRIES = (k == 0) ? QUEUE_DEPTH : QUEUE_DEPTH - 1;

        logic taken;
        logic released;
        logic released_d;

        assign taken = grant_i.valid && (grant_host == HOST_INDEX_W'(h))
                       && (grant_subch == 1'(s)) && (grant_write == 1'(k));
        assign released = (k == 0) ?
            sub_arb_release_i[s].rd_valid && (sub_arb_release_i[s].rd_host == HOST_W'(h)) :
            sub_arb_release_i[s].wr_valid && (sub_arb_release_i[s].wr_host == HOST_W'(h));
        assign released_d = (k == 0) ?
            release_d_q[s].rd_valid && (release_d_q[s].rd_host == HOST_W'(h)) :
            release_d_q[s].wr_valid && (release_d_q[s].wr_host == HOST_W'(h));

        always_ff @(posedge clk) begin
          if (!rst_n) begin
            env_held_q[h][s][k] <= '0;
            ref_held_q[h][s][k] <= '0;
          end else begin
            env_held_q[h][s][k] <= env_held_q[h][s][k] + COUNT_W'(taken) - COUNT_W'(released);
            ref_held_q[h][s][k] <= ref_held_q[h][s][k] + COUNT_W'(taken) - COUNT_W'(released_d);
          end
        end

        // A subchannel releases only what it holds
        always_comb begin
          if (started_q && rst_n && released) begin
            assume (env_held_q[h][s][k] != '0);
          end
        end

        held_matches_a :
        assert property (@(posedge clk) disable iff (!rst_n)
          COUNT_W'(held_q[h][s][k]) == ref_held_q[h][s][k]);

        held_in_range_a :
        assert property (@(posedge clk) disable iff (!rst_n)
          (int'(ref_held_q[h][s][k]) == int'(env_held_q[h][s][k]) + int'(released_d))
            && (int'(ref_held_q[h][s][k]) <= ENTRIES));
      end
    end
  end

  // Releases of other hosts' entries are left out, as are hosts past the last
  always_comb begin
    if (started_q && rst_n) begin
      for (int s = 0; s < SUBCH_PER_CHANNEL; s++) begin
        assume (!sub_arb_release_i[s].rd_valid
                || (int'(sub_arb_release_i[s].rd_host) < NUM_HOSTS));
        assume (!sub_arb_release_i[s].wr_valid
                || (int'(sub_arb_release_i[s].wr_host) < NUM_HOSTS));
      end
      if (rsp_arb_cpl_release_i) begin
        assume (env_pool_q != '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      env_pool_q <= '0;
      ref_pool_q <= '0;
    end else begin
      env_pool_q <= env_pool_q + COUNT_W'(grant_i.valid && grant_write)
                    - COUNT_W'(rsp_arb_cpl_release_i);
      ref_pool_q <= ref_pool_q + COUNT_W'(grant_i.valid && grant_write)
                    - COUNT_W'(completion_release_d_q);
    end
  end

  pool_matches_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(pool_free_q) + int'(ref_pool_q) == NODATA_POOL);

  pool_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (int'(ref_pool_q) == int'(env_pool_q) + int'(completion_release_d_q))
      && (int'(ref_pool_q) <= NODATA_POOL));

  // Entries used per queue, as the arbiter counts them
  logic [QUEUES-1:0][COUNT_W-1:0] queue_used;

  always_comb begin
    queue_used = '0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int s = 0; s < SUBCH_PER_CHANNEL; s++) begin
        for (int k = 0; k < 2; k++) begin
          queue_used[2*s+k] = queue_used[2*s+k] + ref_held_q[h][s][k];
        end
      end
    end
  end

  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    localparam int ENTRIES = (q % 2 == 0) ? QUEUE_DEPTH : QUEUE_DEPTH - 1;

    queue_matches_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      int'(queue_free_q[q]) + int'(queue_used[q]) == ENTRIES);
  end

  // Conditions of the bound for one waiting request, on the counts of this
  // cycle: three free queue entries, the host at most at its cap less two,
  // no registered block of the subchannel, and for a write three free
  // completion places and no registered write block
  logic [SLOTS-1:0] room;

  for (genvar e = 0; e < SLOTS; e++) begin : g_room
    logic [HOST_INDEX_W-1:0] host;
    logic                    subch;
    logic                    write;
    int                      entries;
    int                      cap;

    assign host = HOST_INDEX_W'(group_q[e] >> 1);
    assign subch = group_q[e][0];
    assign write = write_q[e];
    assign entries = write ? QUEUE_DEPTH - 1 : QUEUE_DEPTH;
    assign cap = write ? int'(cap_wr_i[host]) : int'(cap_rd_i[host]);

    assign room[e] = (entries - int'(queue_used[{subch, write}]) >= 3)
                     && (int'(ref_held_q[host][subch][write]) + 2 <= cap)
                     && !block_d_q[subch]
                     && (!write || ((NODATA_POOL - int'(ref_pool_q) >= 3)
                                    && !write_block_d_q[subch]));
  end

  // The watched request is any one request, chosen by a free input as it
  // arrives
  logic                   watching_q;
  logic [SLOT_USED_W-1:0] watched_q;
  logic [   WAITED_W-1:0] waited_q;
  logic                   watched_granted;
  logic                   aged;
  logic [GROUP_W-1:0]     watched_group;
  logic [      SLOTS-1:0] ahead;
  logic                   conditions;
  int                     older;

  assign watched_granted = watching_q && granted[watched_q];
  assign aged = watching_q && (waited_q > WAITED_W'(age_limit_i));
  assign watched_group = group_q[watched_q];

  // Older requests of its group that stage 1 still holds
  for (genvar e = 0; e < SLOTS; e++) begin : g_ahead
    assign ahead[e] = waiting_q[e] && !granted[e] && (group_q[e] == watched_group)
                      && (place_q[e] < place_q[watched_q]);
  end

  assign older = $countones(ahead);
  assign conditions = room[watched_q] && ((ahead & ~room) == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching_q <= 1'b0;
      watched_q  <= '0;
      waited_q   <= '0;
    end else if (!watching_q && new_valid_i && watch_i) begin
      watching_q <= 1'b1;
      watched_q  <= new_slot_i;
      waited_q   <= WAITED_W'(1);
    end else if (watched_granted) begin
      watching_q <= 1'b0;
    end else if (watching_q && (waited_q != WAITED_TOP)) begin
      waited_q <= waited_q + WAITED_W'(1);
    end
  end

  watched_waits_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !watching_q || (waiting_q[watched_q] && (waited_q != '0)));

  // The harness's age of the watched request is the arbiter's, aged from the
  // cycle in which the counter reaches zero
  watched_age_matches_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !watching_q || ((waited_q > WAITED_W'(age_limit_i)) ? (age_left_q[watched_q] == '0)
        : (age_left_q[watched_q] == AGE_W'(age_limit_i) + AGE_W'(1) - AGE_W'(waited_q))));

  // Cycles left to the pick, from the first cycle in which the request is
  // aged and every condition holds, restarted when one fails
  logic              running_q;
  logic [LEFT_W-1:0] left_q;
  logic [LEFT_W-1:0] budget;

  assign budget = LEFT_W'(GROUPS + older * (GROUPS + 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      left_q    <= '0;
    end else if (!aged || watched_granted || !conditions) begin
      running_q <= 1'b0;
      left_q    <= '0;
    end else if (!running_q) begin
      running_q <= 1'b1;
      left_q    <= budget;
    end else if (left_q != '0) begin
      left_q <= left_q - LEFT_W'(1);
    end
  end

  // The pick is registered, so the grant reaches the ingress one cycle after
  // the last cycle the bound allows for the pick
  granted_within_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(running_q && (left_q == '0) && watching_q && !watched_granted));

  // Groups between the last aged pick and the watched group, which the aged
  // round robin may still serve first (from group 0 before any aged pick)
  int between;

  always_comb begin
    between = int'(watched_group);
    for (int g = 0; g < GROUPS; g++) begin
      if (aged_last_q[g]) begin
        between = (int'(watched_group) - g - 1 + GROUPS) % GROUPS;
      end
    end
  end

  // What is left of the budget covers the requests ahead, G + 1 cycles each,
  // and the groups that can still go first. The group that was just granted
  // sits out this cycle and then waits at most G - 1 others.
  budget_covers_rest_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(running_q && watching_q && !watched_granted)
      || (int'(left_q) >= int'(place_q[watched_q]) * (GROUPS + 1)
                          + (group_granted[watched_group] ? 0 : 1 + between)));

  // The bound is met exactly, with and without older requests, and after a
  // restart
  logic [LEFT_W-1:0] start_budget_q;
  logic              restarted_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_budget_q <= '0;
      restarted_q    <= 1'b0;
    end else begin
      if (aged && conditions && !running_q && !watched_granted) begin
        start_budget_q <= budget;
      end
      if (!watching_q) begin
        restarted_q <= 1'b0;
      end else if (running_q && aged && !conditions && !watched_granted) begin
        restarted_q <= 1'b1;
      end
    end
  end

  bound_reached_c :
  cover property (@(posedge clk) disable iff (!rst_n)
    running_q && (left_q == '0) && watched_granted);

  // Behind an older request the bound is met exactly only with six requests
  // of the other groups waiting, which takes eight slots
  if (SLOTS >= 8) begin : g_behind_older
    bound_reached_behind_older_c :
    cover property (@(posedge clk) disable iff (!rst_n)
      running_q && (left_q == '0) && watched_granted
        && (start_budget_q > LEFT_W'(GROUPS)));
  end

  granted_after_restart_c :
  cover property (@(posedge clk) disable iff (!rst_n)
    running_q && restarted_q && watched_granted);

endmodule
