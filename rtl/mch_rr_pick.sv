// Round-robin picker: first request at or after the pointer
module mch_rr_pick #(
    parameter int N = 4,
    localparam int INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [      N-1:0] req_i,
    input  logic               advance_i,
    output logic [      N-1:0] grant_o,
    output logic               grant_valid_o,
    output logic [INDEX_W-1:0] grant_index_o
);

  // Bits at or above the pointer
  logic [      N-1:0] pointer_mask_q;
  logic [      N-1:0] masked_req;
  logic [      N-1:0] masked_first;
  logic [      N-1:0] request_first;
  logic               masked_any;
  logic [INDEX_W-1:0] masked_index;
  logic [INDEX_W-1:0] request_index;
  logic [      N-1:0] pointer_mask_next;

  function automatic logic [INDEX_W-1:0] encode(input logic [N-1:0] onehot);
    logic [INDEX_W-1:0] index;
    index = '0;
    for (int i = 0; i < N; i++) begin
      if (onehot[i]) begin
        index = index | INDEX_W'(i);
      end
    end
    return index;
  endfunction

  // Bit i is set when any lower bit of the source is set. The prefix OR keeps
  // the pointer update off the subtraction's borrow chain.
  function automatic logic [N-1:0] below_any(input logic [N-1:0] bits);
    logic [N-1:0] span;
    logic [N-1:0] below;
    span = bits;
    for (int step = 1; step < N; step = step * 2) begin
      span = span | (span << step);
    end
    below = '0;
    for (int i = 1; i < N; i++) begin
      below[i] = span[i-1];
    end
    return below;
  endfunction

  // Both searches run side by side, and the mask only chooses the result
  assign masked_req        = req_i & pointer_mask_q;
  assign masked_first      = masked_req & (~masked_req + N'(1));
  assign request_first     = req_i & (~req_i + N'(1));
  assign masked_any        = |masked_req;
  assign grant_o           = masked_any ? masked_first : request_first;
  assign grant_valid_o     = |req_i;

  assign masked_index      = encode(masked_first);
  assign request_index     = encode(request_first);
  assign grant_index_o     = masked_any ? masked_index : request_index;

  // The next pointer covers the bits above the grant. Past the top entry it
  // is empty, which wraps to entry 0.
  assign pointer_mask_next = masked_any ? below_any(masked_req) : below_any(req_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_mask_q <= '1;
    end else if (advance_i && grant_valid_o) begin
      pointer_mask_q <= pointer_mask_next;
    end
  end

endmodule
