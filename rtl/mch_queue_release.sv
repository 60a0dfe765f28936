// Release of queue entries to the host arbiter, one per cycle
module mch_queue_release
  import mch_pkg::*;
#(
    parameter int QUEUE_DEPTH = 32
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [QUEUE_DEPTH-1:0] entry_release_i,
    input  logic [     HOST_W-1:0] entry_host_i         [QUEUE_DEPTH],
    output logic [QUEUE_DEPTH-1:0] release_grant_o,
    output logic                   release_grant_valid_o,
    output logic                   release_arb_valid_o,
    output logic [     HOST_W-1:0] release_arb_host_o
);

  localparam int INDEX_W = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1;

  logic [INDEX_W-1:0] unused_grant_index;
  logic               release_valid_q;
  logic [ HOST_W-1:0] release_host_q;

  mch_rr_pick #(
      .N(QUEUE_DEPTH)
  ) u_pick (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_i        (entry_release_i),
      .advance_i    (1'b1),
      .grant_o      (release_grant_o),
      .grant_valid_o(release_grant_valid_o),
      .grant_index_o(unused_grant_index)
  );

  // Report to the arbiter one cycle after the grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
    end else if (release_grant_valid_o || release_valid_q) begin
      release_valid_q <= release_grant_valid_o;
    end
  end

  // The host is taken from the one-hot grant, which comes ahead of its index
  logic [HOST_W-1:0] grant_host;

  always_comb begin
    grant_host = '0;
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      grant_host |= entry_host_i[k] & {HOST_W{release_grant_o[k]}};
    end
  end

  always_ff @(posedge clk) begin
    if (release_grant_valid_o) begin
      release_host_q <= grant_host;
    end
  end

  assign release_arb_valid_o = release_valid_q;
  assign release_arb_host_o  = release_host_q;

endmodule
