// Oldest requester by an age matrix, as a registered one-hot grant. We reduce
// the age matrix one cycle ahead, over the requesters and blocking entries of
// the next cycle, and register the result, so the grant comes from a flop
// through one AND with this cycle's eligible entries. The grant taken in this
// cycle is removed from both sets here, which makes the registered result the
// next oldest and keeps one grant per cycle.
module mch_oldest_pick #(
    parameter int N = 32
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [N-1:0]        eligible_i,
    input  logic [N-1:0]        req_i,
    input  logic [N-1:0]        ahead_i,
    input  logic [N-1:0][N-1:0] older_i,
    input  logic                take_i,
    output logic [N-1:0]        grant_o,
    output logic                grant_valid_o
);

  logic [N-1:0] taken;
  logic [N-1:0] req_left;
  logic [N-1:0] ahead_left;
  logic [N-1:0] oldest;
  logic [N-1:0] oldest_q;

  assign taken = take_i ? grant_o : '0;
  assign req_left = req_i & ~taken;
  assign ahead_left = ahead_i & ~taken;

  // A requester wins when no entry ahead is older than it
  for (genvar k = 0; k < N; k++) begin : g_oldest
    assign oldest[k] = req_left[k] && !(|(older_i[k] & ahead_left));
  end

  // Idle in normal operation, when nothing requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest_q <= '0;
    end else if ((req_i != '0) || (oldest_q != '0)) begin
      oldest_q <= oldest;
    end
  end

  // An entry that left since the reduction is dropped here
  assign grant_o = oldest_q & eligible_i;
  assign grant_valid_o = |grant_o;

endmodule
