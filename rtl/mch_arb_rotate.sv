// Rotating priority pick of the host arbiter, without state
module mch_arb_rotate #(
    parameter int N = 4
) (
    input  logic [N-1:0] req_i,
    input  logic [N-1:0] after_i,
    output logic [N-1:0] grant_o,
    output logic [N-1:0] after_grant_o
);

  logic [N-1:0] masked;
  logic [N-1:0] masked_first;
  logic [N-1:0] request_first;

  assign masked = req_i & after_i;

  // Each bit looks at an OR tree of the bits below it. The usual x & -x
  // form is built as a ripple adder in synthesis and was too slow at 32 groups.
  for (genvar i = 0; i < N; i++) begin : g_bit
    localparam logic [N-1:0] BELOW = (N'(1) << i) - N'(1);

    assign masked_first[i]  = masked[i] && !(|(masked & BELOW));
    assign request_first[i] = req_i[i] && !(|(req_i & BELOW));
    assign after_grant_o[i] = |(grant_o & BELOW);
  end

  assign grant_o = (|masked) ? masked_first : request_first;

endmodule
