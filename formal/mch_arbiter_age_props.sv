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
    input logic                                  rsp_arb_cpl_release_i,

    // Arbiter counts, for the invariants
    input logic [QUEUES-1:0][FREE_W-1:0]                                   queue_free_q,
    input logic [NUM_HOSTS-1:0][SUBCH_PER_CHANNEL-1:0][1:0][CREDIT_W-1:0] held_q,
    input logic [POOL_W-1:0]                                               pool_free_q
);

  localparam int GROUPS = 2 * NUM_HOSTS;
  localparam int GROUP_W = $clog2(GROUPS);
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

  // Waiting slots, their group, kind and arrival order
  logic [SLOTS-1:0]              waiting_q;
  logic [SLOTS-1:0][GROUP_W-1:0] group_q;
  logic [SLOTS-1:0]              write_q;
  logic [SLOTS-1:0][  SLOTS-1:0] older_q;
  logic [SLOTS-1:0]              granted;
  logic [SLOTS-1:0]              arrived;

  for (genvar e = 0; e < SLOTS; e++) begin : g_slot
    assign granted[e] = grant_i.valid && (grant_i.slot == SLOT_W'(e));
    assign arrived[e] = new_valid_i && (new_slot_i == SLOT_USED_W'(e));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        waiting_q[e] <= 1'b0;
        group_q[e]   <= '0;
        write_q[e]   <= 1'b0;
        older_q[e]   <= '0;
      end else if (arrived[e]) begin
        waiting_q[e] <= 1'b1;
        group_q[e]   <= GROUP_W'({new_host_i, new_subch_i});
        write_q[e]   <= new_write_i;
        older_q[e]   <= waiting_q & ~granted;
      end else if (granted[e]) begin
        waiting_q[e] <= 1'b0;
      end
    end
  end

  // The ingress fills only free slots, of channel 0
  always_comb begin
    if (started_q && rst_n && new_valid_i) begin
      assume (!waiting_q[new_slot_i]);
    end
  end

  // Entries the subchannels and the response unit hold, as the environment
  // sees them and as the arbiter counts them one cycle later
  logic [NUM_HOSTS-1:0][SUBCH_PER_CHANNEL-1:0][1:0][COUNT_W-1:0] env_held_q;
  logic [NUM_HOSTS-1:0][SUBCH_PER_CHANNEL-1:0][1:0][COUNT_W-1:0] ref_held_q;
  logic [COUNT_W-1:0]                                             env_pool_q;
  logic [COUNT_W-1:0]                                             ref_pool_q;
  mch_release_t [SUBCH_PER_CHANNEL-1:0]                           release_d_q;
  logic                                                           completion_release_d_q;
  logic [SUBCH_PER_CHANNEL-1:0]                                   write_block_d_q;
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
    end else begin
      release_d_q            <= sub_arb_release_i;
      completion_release_d_q <= rsp_arb_cpl_release_i;
      write_block_d_q        <= sub_arb_wr_block_i;
    end
  end

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    for (genvar s = 0; s < SUBCH_PER_CHANNEL; s++) begin : g_subch
      for (genvar k = 0; k < 2; k++) begin : g_kind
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
  // cycle: three free queue entries, the host at most at its cap less two
  // (a cap of 0 counts as 1), and for a write three free completion places
  // and no registered write block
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
                     && (int'(ref_held_q[host][subch][write]) + 2 <= ((cap == 0) ? 1 : cap))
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
  logic [      SLOTS-1:0] ahead;
  logic                   conditions;
  int                     older;

  assign watched_granted = watching_q && granted[watched_q];
  assign aged = watching_q && (waited_q > WAITED_W'(age_limit_i));

  // Older requests of its group that stage 1 still holds
  for (genvar e = 0; e < SLOTS; e++) begin : g_ahead
    assign ahead[e] = waiting_q[e] && !granted[e] && older_q[watched_q][e]
                      && (group_q[e] == group_q[watched_q]);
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

  bound_reached_behind_older_c :
  cover property (@(posedge clk) disable iff (!rst_n)
    running_q && (left_q == '0) && watched_granted
      && (start_budget_q > LEFT_W'(GROUPS)));

  granted_after_restart_c :
  cover property (@(posedge clk) disable iff (!rst_n)
    running_q && restarted_q && watched_granted);

endmodule
