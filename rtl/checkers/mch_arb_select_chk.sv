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
    input logic [GROUPS-1:0]                               eligible,
    input logic [GROUPS-1:0]                               group_pick,
    input logic                                            pick_valid,
    input logic                                            round_robin_any,
    input logic                                            grant_round_robin_q,
    input logic                                            grant_turn_start_q,
    input logic [QUEUES-1:0]                               queue_pick,
    input logic [QUEUES-1:0]                               queue_candidate,
    input logic [QUEUES-1:0][NUM_HOSTS-1:0][DEFICIT_W-1:0] deficit_q
);

  logic [HOST_INDEX_W-1:0] grant_host;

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
