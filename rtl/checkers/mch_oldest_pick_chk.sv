// Checker for mch_oldest_pick
module mch_oldest_pick_chk #(
    parameter int N = 32
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] eligible_i,
    input logic         take_i,
    input logic [N-1:0] grant_o,
    input logic         grant_valid_o,
    input logic [N-1:0] oldest_q
);

  // The data behind the grant is an AND-OR of the entries, which is right
  // only for a one-hot grant. The caller keeps every requester ahead and in
  // the age matrix, so the reduction names at most one entry.
  pick_one_hot_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(oldest_q));

  grant_eligible_a :
  assert property (@(posedge clk) disable iff (!rst_n) (grant_o & ~eligible_i) == '0);

  grant_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid_o == (grant_o != '0));

  // A grant taken in one cycle is never named again by the next result
  logic [N-1:0] taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else begin
      taken_q <= take_i ? grant_o : '0;
    end
  end

  taken_not_named_again_a :
  assert property (@(posedge clk) disable iff (!rst_n) (oldest_q & taken_q) == '0);

endmodule

bind mch_oldest_pick mch_oldest_pick_chk #(.N(N)) u_chk (.*);
