// Rotating priority pick of the host arbiter that returns the data of the
// granted request instead of a one-hot grant. Each search is a balanced tree
// of 2:1 muxes steered by the request OR of each lower half, so the data
// never waits for a one-hot grant and an AND-OR behind it.
module mch_arb_pick_data #(
    parameter int N = 4,
    parameter int W = 1
) (
    input  logic [N-1:0]        req_i,
    input  logic [N-1:0]        last_i,
    input  logic [N-1:0][W-1:0] data_i,
    output logic                any_o,
    output logic [W-1:0]        data_o
);

  localparam int LEVELS = $clog2(N);
  localparam int LEAVES = 1 << LEVELS;

  logic [N-1:0] after_last;
  logic [N-1:0] masked;

  for (genvar i = 0; i < N; i++) begin : g_bit
    localparam logic [N-1:0] BELOW = (N'(1) << i) - N'(1);

    assign after_last[i] = |(last_i & BELOW);
  end

  assign masked = req_i & after_last;

  // Search trees, first after the last grant and then from the lowest
  // The last leaf is gated, so no request gives zero.
  logic [2*LEAVES-1:1]        masked_any;
  logic [2*LEAVES-1:1][W-1:0] masked_data;
  logic [2*LEAVES-1:1]        request_any;
  logic [2*LEAVES-1:1][W-1:0] request_data;

  for (genvar i = 0; i < LEAVES; i++) begin : g_leaf
    if (i < N - 1) begin : g_inner
      assign masked_any[LEAVES+i]   = masked[i];
      assign masked_data[LEAVES+i]  = data_i[i];
      assign request_any[LEAVES+i]  = req_i[i];
      assign request_data[LEAVES+i] = data_i[i];
    end else if (i == N - 1) begin : g_last
      assign masked_any[LEAVES+i]   = masked[i];
      assign masked_data[LEAVES+i]  = masked[i] ? data_i[i] : '0;
      assign request_any[LEAVES+i]  = req_i[i];
      assign request_data[LEAVES+i] = req_i[i] ? data_i[i] : '0;
    end else begin : g_padding
      assign masked_any[LEAVES+i]   = 1'b0;
      assign masked_data[LEAVES+i]  = '0;
      assign request_any[LEAVES+i]  = 1'b0;
      assign request_data[LEAVES+i] = '0;
    end
  end

  for (genvar node = LEAVES - 1; node >= 1; node--) begin : g_node
    assign masked_any[node] = masked_any[2*node] || masked_any[2*node+1];
    assign masked_data[node] = masked_any[2*node] ? masked_data[2*node] : masked_data[2*node+1];
    assign request_any[node] = request_any[2*node] || request_any[2*node+1];
    assign request_data[node] = request_any[2*node] ? request_data[2*node] : request_data[2*node+1];
  end

  assign any_o  = request_any[1];
  assign data_o = masked_any[1] ? masked_data[1] : request_data[1];

endmodule
