// Checker for mch_age_matrix
module mch_age_matrix_chk #(
    parameter int N = 8
) (
    input logic                clk,
    input logic                rst_n,
    input logic [N-1:0]        insert_i,
    input logic [N-1:0]        remove_i,
    input logic [N-1:0][N-1:0] older_o
);

  // Shadow of the valid set, from the ports
  logic [N-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= (valid_q & ~remove_i) | insert_i;
    end
  end

  // Row of an entry the cycle after its insert
  logic [N-1:0] inserted_q;
  logic [N-1:0][N-1:0] expected_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inserted_q <= '0;
    end else begin
      inserted_q <= insert_i;
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_expected
    assign expected_row[i] = (valid_q & ~inserted_q) | (inserted_q & ((N'(1) << i) - N'(1)));
  end

  for (genvar i = 0; i < N; i++) begin : g_row
    not_older_than_itself_a :
    assert property (@(posedge clk) disable iff (!rst_n) !older_o[i][i]);

    invalid_row_empty_a :
    assert property (@(posedge clk) disable iff (!rst_n) !valid_q[i] |-> older_o[i] == '0);

    insert_is_youngest_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      insert_i[i] |=> older_o[i] == expected_row[i]);

    for (genvar j = i + 1; j < N; j++) begin : g_column
      total_order_a :
      assert property (@(posedge clk) disable iff (!rst_n)
        valid_q[i] && valid_q[j] |-> older_o[i][j] != older_o[j][i]);
    end
  end

endmodule

bind mch_age_matrix mch_age_matrix_chk #(.N(N)) u_chk (.*);
