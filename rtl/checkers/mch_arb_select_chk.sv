// Checker for mch_arb_select
module mch_arb_select_chk
  import mch_pkg::*;
#(
    parameter int NUM_HOSTS = 16,
    parameter int ENTRY_W = 6,
    localparam int GROUPS = 2 * NUM_HOSTS,
    localparam int GROUP_W = $clog2(GROUPS),
    localparam int QUEUES = 2 * SUBCH_PER_CHANNEL,
    localparam int DEFICIT_W = 9,
    localparam int HOST_INDEX_W = (NUM_HOSTS > 1) ? $clog2(NUM_HOSTS) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [GROUPS-1:0] group_valid_i,
    input logic [GROUPS-1:0] group_empty_i,
    input logic [GROUPS-1:0] group_aged_i,

    input logic               grant_valid_o,
    input logic [GROUP_W-1:0] grant_group_o,
    input logic               grant_write_o,

    // Internal state
    input logic [ GROUPS-1:0]                                  eligible,
    input logic [ GROUPS-1:0]                                  group_pick,
    input logic                                                pick_valid,
    input logic                                                round_robin_any,
    input logic [ QUEUES-1:0]                                  served_q,
    input logic [ GROUPS-1:0][     ENTRY_W-1:0]                group_entry_i,
    input logic                                                pick_valid_o,
    input logic [ENTRY_W-1:0]                                  pick_entry_o,
    input logic                                                grant_turn_start_q,
    input logic [ QUEUES-1:0]                                  queue_pick,
    input logic [ QUEUES-1:0]                                  queue_candidate,
    input logic [ QUEUES-1:0][   NUM_HOSTS-1:0][DEFICIT_W-1:0] deficit_q,
    input logic [ GROUPS-1:0]                                  aged_eligible,
    input logic [ GROUPS-1:0]                                  aged_last_q,
    input logic                                                aged_any,
    input logic [ QUEUES-1:0][   NUM_HOSTS-1:0]                host_candidate,
    input logic [ QUEUES-1:0]                                  stay,
    input logic [ QUEUES-1:0]                                  turn_valid_q,
    input logic [ QUEUES-1:0][HOST_INDEX_W-1:0]                turn_host_q
);

  // Reference rotating pick: the first request above the last one, else the
  // lowest, or -1 without a request
  function automatic int first_after(input logic [GROUPS-1:0] req, input int width, input int last);
    first_after = -1;
    for (int i = width - 1; i >= 0; i--) begin
      if (req[i] && (i > last)) begin
        first_after = i;
      end
    end
    if (first_after < 0) begin
      for (int i = width - 1; i >= 0; i--) begin
        if (req[i]) begin
          first_after = i;
        end
      end
    end
  endfunction

  function automatic int last_index(input logic [GROUPS-1:0] last);
    last_index = -1;
    for (int i = 0; i < GROUPS; i++) begin
      if (last[i]) begin
        last_index = i;
      end
    end
  endfunction

  int expected_group;

  always_comb begin
    int queue;
    int host;

    expected_group = -1;
    if (aged_any) begin
      expected_group = first_after(aged_eligible, GROUPS, last_index(aged_last_q));
    end else if (round_robin_any) begin
      queue = 0;
      for (int q = 0; q < QUEUES; q++) begin
        if (queue_pick[q]) begin
          queue = q;
        end
      end
      if (stay[queue]) begin
        host = int'(turn_host_q[queue]);
      end else begin
        host = first_after(
          GROUPS'(host_candidate[queue]),
          NUM_HOSTS,
          turn_valid_q[queue] ? int'(turn_host_q[queue]) : -1
        );
      end
      expected_group = 2 * host + queue / 2;
    end
  end

  logic [HOST_INDEX_W-1:0] grant_host;
  logic                    grant_round_robin_q;
  logic [     ENTRY_W-1:0] picked_entry;

  assign grant_round_robin_q = |served_q;

  always_comb begin
    picked_entry = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (group_pick[g]) begin
        picked_entry = picked_entry | group_entry_i[g];
      end
    end
  end

  if (NUM_HOSTS > 1) begin : g_grant_host
    assign grant_host = grant_group_o[GROUP_W-1:1];
  end else begin : g_one_host
    assign grant_host = '0;
  end

  // One pick, only of an eligible head, whenever an aged head or a queue not
  // served by the round robin in the last cycle has one
  single_pick_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(group_pick));

  pick_eligible_a :
  assert property (@(posedge clk) disable iff (!rst_n) (group_pick & ~eligible) == '0);

  work_conserving_a :
  assert property (@(posedge clk) disable iff (!rst_n) (|(eligible & group_aged_i)) || (|queue_candidate)
      |-> pick_valid && (|group_pick));

  // The data trees pick as the plain rotating picks do, and the slot is the
  // picked group's head
  pick_reference_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (expected_group < 0) ? (group_pick == '0) : (group_pick == GROUPS'(1) << expected_group));

  pick_data_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pick_valid_o == (|group_pick)) && (pick_entry_o == picked_entry));

  served_is_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      served_q
  ) && ((served_q == '0) || (grant_valid_o && served_q[{grant_group_o[0], grant_write_o}])));

  // No group twice in a row, and no queue twice in a row by the round robin
  no_group_repeat_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid_o |-> !group_pick[grant_group_o]);

  no_queue_repeat_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid_o && grant_round_robin_q && round_robin_any
      |-> !queue_pick[{
    grant_group_o[0], grant_write_o
  }]);

  // A pick within a turn finds a line left in the deficit
  deficit_not_overdrawn_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid_o && grant_round_robin_q && !grant_turn_start_q
      |-> deficit_q[{grant_group_o[0], grant_write_o}][grant_host] != '0);

endmodule

bind mch_arb_select mch_arb_select_chk #(
    .NUM_HOSTS(NUM_HOSTS),
    .ENTRY_W  (ENTRY_W)
) u_chk (.*);
