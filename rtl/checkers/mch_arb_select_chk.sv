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

    input logic [NUM_ENTRIES-1:0]                   entry_valid_i,
    input logic [NUM_ENTRIES-1:0][HOST_INDEX_W-1:0] entry_host_i,
    input logic [NUM_ENTRIES-1:0][ NUM_ENTRIES-1:0] entry_older_i,

    input logic [NUM_ENTRIES-1:0] grant_o,
    input logic                   grant_valid_o,

    // Internal state
    input logic [NUM_ENTRIES-1:0]                               candidate,
    input logic [NUM_ENTRIES-1:0]                               aged_candidate,
    input logic [     QUEUES-1:0]                               round_robin_grant,
    input logic [     QUEUES-1:0]                               stay,
    input logic [     QUEUES-1:0][NUM_HOSTS-1:0]                current_host,
    input logic [     QUEUES-1:0][NUM_HOSTS-1:0][DEFICIT_W-1:0] deficit_q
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
        round_robin_grant[q] && stay[q] && current_host[q][h] |-> deficit_q[q][h] != '0);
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
