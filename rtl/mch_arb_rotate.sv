// Rotating priority pick of the host arbiter, without state
module mch_arb_rotate #(
    parameter int N = 4
) (
    input  logic [N-1:0] req_i,
    input  logic [N-1:0] last_i,
    output logic [N-1:0] grant_o
);

  logic [N-1:0] after_last;
  logic [N-1:0] masked;
  logic [N-1:0] masked_first;
  logic [N-1:0] request_first;

  // Each bit looks at an OR tree of the bits below it. The usual x & -x form
  // is built as a ripple carry in synthesis and was too slow at 32 groups.
  for (genvar i = 0; i < N; i++) begin : g_bit
    localparam logic [N-1:0] BELOW = (N'(1) << i) - N'(1);

    assign after_last[i]    = |(last_i & BELOW);
    assign masked_first[i]  = masked[i] && !(|(masked & BELOW));
    assign request_first[i] = req_i[i] && !(|(req_i & BELOW));
  end

  assign masked  = req_i & after_last;
  assign grant_o = (|masked) ? masked_first : request_first;

endmodule
