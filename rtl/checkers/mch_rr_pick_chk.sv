// Checker for mch_rr_pick
module mch_rr_pick_chk #(
    parameter int N = 4,
    localparam int INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic [      N-1:0] req_i,
    input logic               advance_i,
    input logic [      N-1:0] grant_o,
    input logic               grant_valid_o,
    input logic [INDEX_W-1:0] grant_index_o
);

  grant_one_hot_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant_o));

  grant_requested_a :
  assert property (@(posedge clk) disable iff (!rst_n) (grant_o & ~req_i) == '0);

  grant_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid_o == (grant_o != '0));

  grant_index_a :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid_o |-> grant_o[grant_index_o]);

  // Pointer rebuilt from the ports
  logic [INDEX_W-1:0] pointer_q;
  logic [INDEX_W-1:0] expected_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '0;
    end else if (advance_i && grant_valid_o) begin
      pointer_q <= (int'(grant_index_o) == N - 1) ? '0 : grant_index_o + INDEX_W'(1);
    end
  end

  always_comb begin
    expected_index = '0;
    for (int k = N - 1; k >= 0; k--) begin
      if (req_i[(int'(pointer_q)+k)%N]) begin
        expected_index = INDEX_W'((int'(pointer_q) + k) % N);
      end
    end
  end

  first_at_or_after_pointer_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid_o |-> grant_index_o == expected_index);

endmodule

bind mch_rr_pick mch_rr_pick_chk #(.N(N)) u_chk (.*);
