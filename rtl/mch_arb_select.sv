// Stage 2 of the host arbiter. It masks each group head against the grants
// still in flight, picks an aged head round robin over the groups, and
// otherwise lets the four queues take turns, each with its own deficit round
// robin over hosts. The pick is registered, and deficits and turns move one
// cycle later from that register.
module mch_arb_select
  import mch_pkg::*;
#(
    parameter int NUM_HOSTS = 16,
    parameter int ENTRY_W = 6,
    localparam int GROUPS = 2 * NUM_HOSTS,
    localparam int GROUP_W = $clog2(GROUPS),
    localparam int QUEUES = 2 * SUBCH_PER_CHANNEL,
    localparam int ROOM_LEVELS = 2
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_HOSTS-1:0][7:0] regs_quantum_i,

    // Stage-1 flags, with the older grant in flight already taken off. The
    // room flags are those that stage 1 will register in this cycle.
    input logic [     GROUPS-1:0]                  group_valid_i,
    input logic [     GROUPS-1:0][    ENTRY_W-1:0] group_entry_i,
    input logic [     GROUPS-1:0]                  group_write_i,
    input logic [     GROUPS-1:0]                  group_aged_i,
    input logic [     GROUPS-1:0]                  group_cap_ok_i,
    input logic [     QUEUES-1:0][ROOM_LEVELS-1:0] queue_room_next_i,
    input logic [ROOM_LEVELS-1:0]                  pool_room_next_i,

    input logic [SUBCH_PER_CHANNEL-1:0] write_block_i,
    input logic [SUBCH_PER_CHANNEL-1:0] block_i,
    input logic [           GROUPS-1:0] group_empty_i,

    // Pick, and the same registered as the grant
    output logic               pick_valid_o,
    output logic [ENTRY_W-1:0] pick_entry_o,
    output logic               grant_valid_o,
    output logic [GROUP_W-1:0] grant_group_o,
    output logic [ENTRY_W-1:0] grant_entry_o,
    output logic               grant_write_o
);

  localparam int DEFICIT_W = 9;
  localparam int HOST_INDEX_W = (NUM_HOSTS > 1) ? $clog2(NUM_HOSTS) : 1;

  logic              grant_turn_start_q;
  logic [GROUPS-1:0] grant_onehot_q;
  logic [QUEUES-1:0] served_q;

  // Room left after the newer grant in flight. The room for the pick of this
  // cycle is chosen before the register, because choosing it after the
  // grant register put the grant's fanout in front of every head.
  logic [QUEUES-1:0] queue_ok_q;
  logic              pool_ok_q;

  // Eligible heads, a group sits out the cycle after its own pick
  logic [GROUPS-1:0] eligible;
  logic [GROUPS-1:0] aged_eligible;

  for (genvar g = 0; g < GROUPS; g++) begin : g_eligible
    localparam int SUBCH = g % 2;

    logic write_ok;

    assign write_ok = !group_write_i[g] || (pool_ok_q && !write_block_i[SUBCH]);
    assign eligible[g] = group_valid_i[g] && !grant_onehot_q[g] && group_cap_ok_i[g] && write_ok
                         && !block_i[SUBCH] && queue_ok_q[{1'(SUBCH), group_write_i[g]}];
  end

  assign aged_eligible = eligible & group_aged_i;

  // What a pick of each group grants
  typedef struct packed {
    logic [ENTRY_W-1:0] entry;
    logic [GROUP_W-1:0] group;
    logic               write;
    logic [QUEUES-1:0]  queue_hit;
  } pick_data_t;

  pick_data_t [GROUPS-1:0] group_data;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group_data
    localparam int SUBCH = g % 2;

    logic [QUEUES-1:0] queue_hit;

    for (genvar q = 0; q < QUEUES; q++) begin : g_queue
      assign queue_hit[q] = (q / 2 == SUBCH) && (group_write_i[g] == 1'(q % 2));
    end

    assign group_data[g] = '{
            entry: group_entry_i[g],
            group: GROUP_W'(g),
            write: group_write_i[g],
            queue_hit: queue_hit
        };
  end

  // Aged heads, round robin over groups
  logic                    aged_any;
  logic       [GROUPS-1:0] aged_last_q;
  pick_data_t              aged_data;

  mch_arb_pick_data #(
      .N(GROUPS),
      .W($bits(pick_data_t))
  ) u_aged_pick (
      .req_i (aged_eligible),
      .last_i(aged_last_q),
      .data_i(group_data),
      .any_o (aged_any),
      .data_o(aged_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aged_last_q <= '0;
    end else if (aged_any) begin
      aged_last_q <= GROUPS'(1) << aged_data.group;
    end
  end

  // Candidates per queue and host
  logic [QUEUES-1:0][NUM_HOSTS-1:0] host_candidate;
  logic [QUEUES-1:0]                queue_candidate;

  for (genvar q = 0; q < QUEUES; q++) begin : g_queue_candidate
    localparam int SUBCH = q / 2;
    localparam int KIND = q % 2;

    logic just_served;

    assign just_served = served_q[q];

    for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
      assign host_candidate[q][h] = eligible[2*h+SUBCH] && (group_write_i[2*h+SUBCH] == 1'(KIND))
                                    && !just_served;
    end
  end

  // Deficit round robin over hosts, per queue
  logic       [QUEUES-1:0]                                  turn_valid_q;
  logic       [QUEUES-1:0][HOST_INDEX_W-1:0]                turn_host_q;
  logic       [QUEUES-1:0][   NUM_HOSTS-1:0][DEFICIT_W-1:0] deficit_q;
  logic       [QUEUES-1:0]                                  stay;
  pick_data_t [QUEUES-1:0]                                  queue_data;

  for (genvar q = 0; q < QUEUES; q++) begin : g_turn
    localparam int SUBCH = q / 2;
    localparam int KIND = q % 2;

    logic       [NUM_HOSTS-1:0] current;
    pick_data_t [NUM_HOSTS-1:0] host_data;
    pick_data_t                 next_data;
    pick_data_t                 current_data;

    for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
      assign current[h] = turn_valid_q[q] && (turn_host_q[q] == HOST_INDEX_W'(h));
      assign host_data[h] = '{
              entry: group_entry_i[2*h+SUBCH],
              group: GROUP_W'(2 * h + SUBCH),
              write: 1'(KIND),
              queue_hit: QUEUES'(1) << q
          };
    end

    always_comb begin
      current_data = '0;
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (current[h]) begin
          current_data = current_data | host_data[h];
        end
      end
    end

    assign stay[q] = |(current & host_candidate[q] & deficit_left(deficit_q[q]));

    // Next candidate after the current host, wrapping to the lowest
    mch_arb_pick_data #(
        .N(NUM_HOSTS),
        .W($bits(pick_data_t))
    ) u_host_pick (
        .req_i (host_candidate[q]),
        .last_i(current),
        .data_i(host_data),
        .any_o (queue_candidate[q]),
        .data_o(next_data)
    );

    assign queue_data[q] = stay[q] ? current_data : next_data;
  end

  function automatic logic [NUM_HOSTS-1:0] deficit_left(
      input logic [NUM_HOSTS-1:0][DEFICIT_W-1:0] deficit);
    for (int h = 0; h < NUM_HOSTS; h++) begin
      deficit_left[h] = (deficit[h] != '0);
    end
  endfunction

  // Queue turns
  logic                    round_robin_any;
  logic       [QUEUES-1:0] queue_pick;
  logic       [QUEUES-1:0] queue_last_q;
  logic                    queue_any;
  pick_data_t              round_robin_data;

  assign round_robin_any = !aged_any && queue_any;

  mch_arb_rotate #(
      .N(QUEUES)
  ) u_queue_pick (
      .req_i  (queue_candidate),
      .last_i (queue_last_q),
      .grant_o(queue_pick)
  );

  mch_arb_pick_data #(
      .N(QUEUES),
      .W($bits(pick_data_t))
  ) u_queue_data (
      .req_i (queue_candidate),
      .last_i(queue_last_q),
      .data_i(queue_data),
      .any_o (queue_any),
      .data_o(round_robin_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_last_q <= '0;
    end else if (round_robin_any) begin
      queue_last_q <= queue_pick;
    end
  end

  // Pick
  logic       [GROUPS-1:0] group_pick;
  logic                    pick_valid;
  logic                    pick_turn_start;
  pick_data_t              pick_data;

  assign pick_valid = aged_any || round_robin_any;
  assign pick_turn_start = |(queue_pick & ~stay);

  // The trees give the pick as data, zero when nothing is picked, and the
  // one-hot pick is decoded from its group for the registers that need it
  assign pick_data = aged_any ? aged_data : round_robin_data;
  assign group_pick = pick_valid ? GROUPS'(1) << pick_data.group : '0;
  assign pick_valid_o = pick_valid;
  assign pick_entry_o = pick_data.entry;

  // Grant registers, loaded every cycle so that the late pick drives no enable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid_o      <= 1'b0;
      grant_group_o      <= '0;
      grant_entry_o      <= '0;
      grant_write_o      <= 1'b0;
      grant_turn_start_q <= 1'b0;
    end else begin
      grant_valid_o      <= pick_valid;
      grant_group_o      <= pick_data.group;
      grant_entry_o      <= pick_data.entry;
      grant_write_o      <= pick_data.write;
      grant_turn_start_q <= round_robin_any && pick_turn_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_onehot_q <= '0;
    end else begin
      grant_onehot_q <= group_pick;
    end
  end

  // Room after this pick and the queue that the round robin served
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_ok_q <= '0;
      pool_ok_q  <= 1'b0;
      served_q   <= '0;
    end else begin
      for (int q = 0; q < QUEUES; q++) begin
        queue_ok_q[q] <= queue_room_next_i[q][pick_data.queue_hit[q]];
      end
      pool_ok_q <= pool_room_next_i[pick_data.write];
      served_q  <= round_robin_any ? queue_pick : '0;
    end
  end

  // Turns and deficits from the registered grant
  logic [HOST_INDEX_W-1:0] grant_host;

  if (NUM_HOSTS > 1) begin : g_grant_host
    assign grant_host = grant_group_o[GROUP_W-1:1];
  end else begin : g_one_host
    assign grant_host = '0;
  end

  for (genvar q = 0; q < QUEUES; q++) begin : g_deficit
    localparam int SUBCH = q / 2;

    logic served;

    assign served = served_q[q];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        turn_valid_q[q] <= 1'b0;
        turn_host_q[q]  <= '0;
      end else if (served && grant_turn_start_q) begin
        turn_valid_q[q] <= 1'b1;
        turn_host_q[q]  <= grant_host;
      end
    end

    // A turn adds the quantum to what is left of the last one, carrying at
    // most one quantum so that a host held back by its cap cannot save up a
    // long burst
    for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
      logic                 granted;
      logic [DEFICIT_W-1:0] quantum;
      logic [DEFICIT_W-1:0] carried;

      assign granted = served && (grant_host == HOST_INDEX_W'(h));
      assign quantum = (regs_quantum_i[h] == '0) ? DEFICIT_W'(1) : DEFICIT_W'(regs_quantum_i[h]);
      assign carried = (deficit_q[q][h] > quantum) ? quantum : deficit_q[q][h];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          deficit_q[q][h] <= '0;
        end else if (group_empty_i[2*h+SUBCH]) begin
          deficit_q[q][h] <= '0;
        end else if (granted && grant_turn_start_q) begin
          deficit_q[q][h] <= carried + quantum - DEFICIT_W'(1);
        end else if (granted) begin
          deficit_q[q][h] <= deficit_q[q][h] - DEFICIT_W'(1);
        end
      end
    end
  end

endmodule
