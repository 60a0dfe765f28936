// Oldest requester by an age matrix, as a one-hot grant
module mch_oldest_pick #(
    parameter  int N       = 32,
    localparam int INDEX_W = $clog2(N)
) (
    input  logic [      N-1:0]        req_i,
    input  logic [      N-1:0]        ahead_i,
    input  logic [      N-1:0][N-1:0] older_i,
    output logic [      N-1:0]        grant_o,
    output logic                      grant_valid_o,
    output logic [INDEX_W-1:0]        grant_index_o
);

  logic [N-1:0] oldest;

  // A requester wins when no member of ahead_i is older than it. The grant is
  // dropped unless exactly one wins, so valid and index follow a one-hot grant.
  always_comb begin
    grant_index_o = '0;
    for (int k = 0; k < N; k++) begin
      oldest[k] = req_i[k] && !(|(older_i[k] & ahead_i));
    end
    grant_o = ((oldest & (oldest - N'(1))) == '0) ? oldest : '0;
    for (int k = 0; k < N; k++) begin
      if (grant_o[k]) begin
        grant_index_o = INDEX_W'(k);
      end
    end
  end

  assign grant_valid_o = |grant_o;

endmodule
