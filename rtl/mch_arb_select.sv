// Grant selection of the host arbiter. The per-entry flags arrive registered
// and one grant old, so the first step corrects them for the grant of the
// previous cycle: its group moves on to the second entry, and the queue, cap
// and pool counts it used must show two free places instead of one. The
// oldest aged candidate wins outright. Otherwise each host offers its oldest
// candidate, a round robin over the subchannel queues picks a queue, and that
// queue's deficit round robin picks the host.
module mch_arb_select
  import mch_pkg::*;
#(
    parameter int NUM_HOSTS = 16,
    parameter int NUM_ENTRIES = 64,
    localparam int HOST_INDEX_W = (NUM_HOSTS > 1) ? $clog2(NUM_HOSTS) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_HOSTS-1:0][7:0] regs_quantum_i,

    // Entry descriptors
    input logic [NUM_ENTRIES-1:0]                   entry_valid_i,
    input logic [NUM_ENTRIES-1:0][HOST_INDEX_W-1:0] entry_host_i,
    input logic [NUM_ENTRIES-1:0]                   entry_subch_i,
    input logic [NUM_ENTRIES-1:0]                   entry_write_i,

    // Flags registered from the state of the previous cycle
    input logic [NUM_ENTRIES-1:0] entry_first_i,
    input logic [NUM_ENTRIES-1:0] entry_second_i,
    input logic [NUM_ENTRIES-1:0] entry_queue_one_i,
    input logic [NUM_ENTRIES-1:0] entry_queue_two_i,
    input logic [NUM_ENTRIES-1:0] entry_cap_one_i,
    input logic [NUM_ENTRIES-1:0] entry_cap_two_i,
    input logic [NUM_ENTRIES-1:0] entry_aged_i,
    input logic                   pool_one_i,
    input logic                   pool_two_i,

    input logic [SUBCH_PER_CHANNEL-1:0] write_block_i,

    // Arrival order and host match of entry pairs
    input logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] entry_older_i,
    input logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] entry_same_host_i,

    output logic [        NUM_ENTRIES-1:0]                grant_o,
    output logic                                          grant_valid_o,
    output logic [SUBCH_PER_CHANNEL*2-1:0][NUM_HOSTS-1:0] grant_queue_host_o,
    output logic                                          grant_write_o
);

  localparam int DEFICIT_W = 9;
  localparam int QUEUES = SUBCH_PER_CHANNEL * 2;
  localparam int QUEUE_INDEX_W = $clog2(QUEUES);

  logic [HOST_INDEX_W-1:0] grant_host;
  logic                    grant_subch;

  // Previous grant
  logic                    last_valid_q;
  logic [HOST_INDEX_W-1:0] last_host_q;
  logic                    last_subch_q;
  logic                    last_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
    end else begin
      last_valid_q <= grant_valid_o;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_host_q  <= '0;
      last_subch_q <= 1'b0;
      last_write_q <= 1'b0;
    end else if (grant_valid_o) begin
      last_host_q  <= grant_host;
      last_subch_q <= grant_subch;
      last_write_q <= grant_write_o;
    end
  end

  // Candidates
  logic                   pool_ok;
  logic [NUM_ENTRIES-1:0] candidate;
  logic [NUM_ENTRIES-1:0] aged_candidate;

  assign pool_ok = (last_valid_q && last_write_q) ? pool_two_i : pool_one_i;

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_candidate
    logic same_group;
    logic same_queue;
    logic head;
    logic queue_ok;
    logic cap_ok;
    logic write_ok;

    assign same_group = last_valid_q && (entry_host_i[e] == last_host_q)
                        && (entry_subch_i[e] == last_subch_q);
    assign same_queue = last_valid_q && (entry_subch_i[e] == last_subch_q)
                        && (entry_write_i[e] == last_write_q);
    assign head = same_group ? entry_second_i[e] : entry_first_i[e];
    assign queue_ok = same_queue ? entry_queue_two_i[e] : entry_queue_one_i[e];
    assign cap_ok = (same_group && same_queue) ? entry_cap_two_i[e] : entry_cap_one_i[e];
    assign write_ok = !entry_write_i[e] || (pool_ok && !write_block_i[entry_subch_i[e]]);
    assign candidate[e] = entry_valid_i[e] && head && queue_ok && cap_ok && write_ok;
  end

  assign aged_candidate = candidate & entry_aged_i;

  // Oldest candidate of each host, oldest aged candidate overall
  logic [NUM_ENTRIES-1:0] host_oldest;
  logic [NUM_ENTRIES-1:0] aged_oldest;
  logic                   aged_any;

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_oldest
    assign host_oldest[e] = candidate[e]
                            && !(|(entry_older_i[e] & entry_same_host_i[e] & candidate));
    assign aged_oldest[e] = aged_candidate[e] && !(|(entry_older_i[e] & aged_candidate));
  end

  assign aged_any = |aged_candidate;

  // Each host offers only its oldest candidate, to the deficit round robin
  // of that candidate's queue. Every queue keeps its own pointer and
  // deficits. A shared pointer would let a host whose queue fills only now
  // and then be passed over for as long as its neighbours in the order keep
  // asking for the same queue, which starved single hosts for close to the
  // age limit.
  logic [   QUEUES-1:0][NUM_ENTRIES-1:0] queue_member;
  logic [NUM_HOSTS-1:0][NUM_ENTRIES-1:0] host_member;
  logic [   QUEUES-1:0][  NUM_HOSTS-1:0] host_candidate;
  logic [   QUEUES-1:0][  NUM_HOSTS-1:0] host_backlog;
  logic [   QUEUES-1:0]                  queue_candidate;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_member
      assign host_member[h][e] = (entry_host_i[e] == HOST_INDEX_W'(h));
    end
  end

  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_member
      assign queue_member[q][e] = ({entry_subch_i[e], entry_write_i[e]} == QUEUE_INDEX_W'(q));
    end
    for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
      assign host_candidate[q][h] = |(host_oldest & queue_member[q] & host_member[h]);
      assign host_backlog[q][h]   = |(entry_valid_i & queue_member[q] & host_member[h]);
    end
    assign queue_candidate[q] = |(host_oldest & queue_member[q]);
  end

  // Queue order
  logic                     any_candidate;
  logic                     round_robin_any;
  logic [       QUEUES-1:0] queue_select;
  logic                     unused_queue_valid;
  logic [QUEUE_INDEX_W-1:0] unused_queue_index;

  assign any_candidate   = |queue_candidate;
  assign round_robin_any = !aged_any && any_candidate;

  mch_rr_pick #(
      .N(QUEUES)
  ) u_queue_pick (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_i        (queue_candidate),
      .advance_i    (round_robin_any),
      .grant_o      (queue_select),
      .grant_valid_o(unused_queue_valid),
      .grant_index_o(unused_queue_index)
  );

  // Deficit round robin over hosts, per queue
  logic [QUEUES-1:0]                                  current_valid_q;
  logic [QUEUES-1:0][HOST_INDEX_W-1:0]                current_q;
  logic [QUEUES-1:0][   NUM_HOSTS-1:0]                current_host;
  logic [QUEUES-1:0][   NUM_HOSTS-1:0][DEFICIT_W-1:0] deficit_q;
  logic [QUEUES-1:0][   NUM_HOSTS-1:0]                deficit_left;
  logic [QUEUES-1:0]                                  stay;
  logic [QUEUES-1:0]                                  round_robin_grant;
  logic [QUEUES-1:0]                                  turn_start;
  logic [QUEUES-1:0][   NUM_HOSTS-1:0]                next_host;
  logic [QUEUES-1:0]                                  unused_host_valid;
  logic [QUEUES-1:0][HOST_INDEX_W-1:0]                next_host_index;
  logic [QUEUES-1:0][   NUM_HOSTS-1:0]                host_select;

  for (genvar q = 0; q < QUEUES; q++) begin : g_round_robin
    for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
      assign deficit_left[q][h] = (deficit_q[q][h] != '0);
      assign current_host[q][h] = current_valid_q[q] && (current_q[q] == HOST_INDEX_W'(h));
    end

    assign stay[q] = |(host_candidate[q] & current_host[q] & deficit_left[q]);
    assign round_robin_grant[q] = round_robin_any && queue_select[q];
    assign turn_start[q] = round_robin_grant[q] && !stay[q];

    mch_rr_pick #(
        .N(NUM_HOSTS)
    ) u_host_pick (
        .clk          (clk),
        .rst_n        (rst_n),
        .req_i        (host_candidate[q]),
        .advance_i    (turn_start[q]),
        .grant_o      (next_host[q]),
        .grant_valid_o(unused_host_valid[q]),
        .grant_index_o(next_host_index[q])
    );

    assign host_select[q] = stay[q] ? current_host[q] : next_host[q];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        current_valid_q[q] <= 1'b0;
        current_q[q]       <= '0;
      end else if (turn_start[q]) begin
        current_valid_q[q] <= 1'b1;
        current_q[q]       <= next_host_index[q];
      end
    end

    // A turn adds the quantum to what is left from the last turn, carrying at
    // most one quantum over so that a host held back by its cap cannot build
    // up a long burst. A quantum of zero counts as one line.
    for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_deficit
      logic [DEFICIT_W-1:0] quantum;
      logic [DEFICIT_W-1:0] carried;
      logic [DEFICIT_W-1:0] turn_deficit;

      assign quantum = (regs_quantum_i[h] == '0) ? DEFICIT_W'(1) : DEFICIT_W'(regs_quantum_i[h]);
      assign carried = (deficit_q[q][h] > quantum) ? quantum : deficit_q[q][h];
      assign turn_deficit = carried + quantum - DEFICIT_W'(1);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          deficit_q[q][h] <= '0;
        end else if (!host_backlog[q][h]) begin
          deficit_q[q][h] <= '0;
        end else if (turn_start[q] && next_host[q][h]) begin
          deficit_q[q][h] <= turn_deficit;
        end else if (round_robin_grant[q] && stay[q] && current_host[q][h]) begin
          deficit_q[q][h] <= deficit_q[q][h] - DEFICIT_W'(1);
        end
      end
    end
  end

  // Grant, also as queue and host, which the arbiter's counts take because
  // it is ready well before the entry vector and needs no encode
  logic [QUEUES-1:0][NUM_HOSTS-1:0] aged_queue_host;

  for (genvar q = 0; q < QUEUES; q++) begin : g_grant_queue
    for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
      assign aged_queue_host[q][h] = |(aged_oldest & queue_member[q] & host_member[h]);
    end
    assign grant_queue_host_o[q] = aged_any ? aged_queue_host[q]
                                            : (round_robin_grant[q] ? host_select[q] : '0);
  end

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_grant
    logic [QUEUE_INDEX_W-1:0] queue;
    assign queue = {entry_subch_i[e], entry_write_i[e]};
    assign grant_o[e] = aged_any ? aged_oldest[e]
                                 : (host_oldest[e] && queue_select[queue]
                                    && host_select[queue][entry_host_i[e]]);
  end

  assign grant_valid_o = aged_any || any_candidate;

  always_comb begin
    grant_host    = '0;
    grant_subch   = 1'b0;
    grant_write_o = 1'b0;
    for (int q = 0; q < QUEUES; q++) begin
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (grant_queue_host_o[q][h]) begin
          grant_host    = grant_host | HOST_INDEX_W'(h);
          grant_subch   = grant_subch | q[1];
          grant_write_o = grant_write_o | q[0];
        end
      end
    end
  end

endmodule
