// Checker for mch_arb_select
module mch_arb_select_chk
  import mch_pkg::*;
#(
    parameter int NUM_HOSTS = 16,
    parameter int NUM_ENTRIES = 64,
    localparam int HOST_INDEX_W = (NUM_HOSTS > 1) ? $clog2(NUM_HOSTS) : 1,
    localparam int DEFICIT_W = 9,
    localparam int QUEUES = SUBCH_PER_CHANNEL * 2
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_HOSTS-1:0][7:0] regs_quantum_i,

    input logic [NUM_ENTRIES-1:0]                   entry_valid_i,
    input logic [NUM_ENTRIES-1:0][HOST_INDEX_W-1:0] entry_host_i,
    input logic [NUM_ENTRIES-1:0][ NUM_ENTRIES-1:0] entry_older_i,

    input logic [NUM_ENTRIES-1:0] grant_o,
    input logic                   grant_valid_o,

    // Internal state
    input logic [ NUM_ENTRIES-1:0]                               candidate,
    input logic [ NUM_ENTRIES-1:0]                               aged_candidate,
    input logic [      QUEUES-1:0]                               round_robin_grant,
    input logic [      QUEUES-1:0]                               stay,
    input logic [      QUEUES-1:0][NUM_HOSTS-1:0]                current_host,
    input logic [      QUEUES-1:0][NUM_HOSTS-1:0][DEFICIT_W-1:0] deficit,
    input logic [      QUEUES-1:0][NUM_HOSTS-1:0]                deficit_left,
    input logic [      QUEUES-1:0][NUM_HOSTS-1:0]                spent_q,
    input logic [      QUEUES-1:0]                               turn_started_q,
    input logic [      QUEUES-1:0][NUM_HOSTS-1:0]                host_select,
    input logic                                                  last_valid_q,
    input logic [HOST_INDEX_W-1:0]                               last_host_q,
    input logic                                                  last_subch_q,
    input logic                                                  last_write_q
);

  // Work conserving: a grant whenever any entry is a candidate
  grant_when_candidate_a :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid_o == (candidate != '0));

  grant_is_candidate_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      grant_o
  ) && (grant_o & ~candidate) == '0);

  aged_first_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    aged_candidate != '0 |-> (grant_o & aged_candidate) != '0);

  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
      deficit_no_underflow_a :
      assert property (@(posedge clk) disable iff (!rst_n)
        round_robin_grant[q] && stay[q] && current_host[q][h] |-> deficit[q][h] != '0);

      deficit_left_matches_a :
      assert property (@(posedge clk) disable iff (!rst_n)
        deficit_left[q][h] == (deficit[q][h] != '0));
    end
  end

  // The deficits take the round-robin grant one cycle late, and it is the
  // grant the select recorded. A turn carries at most one quantum over.
  for (genvar q = 0; q < QUEUES; q++) begin : g_spent
    spent_follows_grant_a :
    assert property (@(posedge clk) disable iff (!rst_n) spent_q[q] == $past(
        round_robin_grant[q] ? host_select[q] : '0
    ));

    spent_matches_last_a :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        spent_q[q]
    ) && (!turn_started_q[q] || spent_q[q] != '0) &&
        (spent_q[q] == '0 ||
         (last_valid_q && {last_subch_q, last_write_q} == 2'(q) && spent_q[q][last_host_q])));

    // A lowered quantum may leave a larger deficit behind until the host's
    // next turn or until its deficit runs out, so the bound skips that time
    for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
      logic [DEFICIT_W-1:0] quantum;
      logic [          7:0] quantum_previous_q;
      logic                 stale_q;
      logic                 turn_now;
      logic                 exempt;

      assign quantum  = (regs_quantum_i[h] == '0) ? DEFICIT_W'(1) : DEFICIT_W'(regs_quantum_i[h]);
      assign turn_now = spent_q[q][h] && turn_started_q[q];
      assign exempt   = (stale_q || (regs_quantum_i[h] != quantum_previous_q)) && !turn_now;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          quantum_previous_q <= '0;
          stale_q            <= 1'b0;
        end else begin
          quantum_previous_q <= regs_quantum_i[h];
          if (regs_quantum_i[h] != quantum_previous_q) begin
            stale_q <= 1'b1;
          end else if (turn_now || deficit[q][h] == '0) begin
            stale_q <= 1'b0;
          end
        end
      end

      deficit_within_two_quanta_a :
      assert property (@(posedge clk) disable iff (!rst_n)
        !exempt |-> deficit[q][h] < quantum + quantum);
    end
  end

  one_queue_per_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(round_robin_grant));

  // Per entry: no older candidate of the same host was passed over, and the
  // oldest aged candidate wins. Every cycle in which an aged candidate loses,
  // an older aged entry leaves, so it can lose fewer than NUM_ENTRIES times.
  int unsigned aged_losses_q[NUM_ENTRIES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        aged_losses_q[e] <= 0;
      end
    end else begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (!entry_valid_i[e]) begin
          aged_losses_q[e] <= 0;
        end else if (aged_candidate[e] && !grant_o[e]) begin
          aged_losses_q[e] <= aged_losses_q[e] + 1;
        end
      end
    end
  end

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_entry
    logic [NUM_ENTRIES-1:0] same_host;

    for (genvar j = 0; j < NUM_ENTRIES; j++) begin : g_same_host
      assign same_host[j] = (entry_host_i[j] == entry_host_i[e]);
    end

    older_of_host_first_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      grant_o[e] && aged_candidate == '0 |->
        (entry_older_i[e] & same_host & candidate) == '0);

    oldest_aged_first_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      grant_o[e] && aged_candidate != '0 |-> (entry_older_i[e] & aged_candidate) == '0);

    aged_bound_a :
    assert property (@(posedge clk) disable iff (!rst_n) aged_losses_q[e] < NUM_ENTRIES);
  end

endmodule

bind mch_arb_select mch_arb_select_chk #(
    .NUM_HOSTS  (NUM_HOSTS),
    .NUM_ENTRIES(NUM_ENTRIES)
) u_chk (.*);
