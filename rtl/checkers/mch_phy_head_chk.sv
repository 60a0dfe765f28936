// Assertions on the head-state table
module mch_phy_head_chk
  import mch_pkg::*;
#(
    parameter int RETIRE_LANES = 4
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic         [RETIRE_LANES-1:0]             window_head_valid_i,
    input mch_dfi_cmd_t [RETIRE_LANES-1:0]             window_head_cmd_i,
    input logic         [RETIRE_LANES-1:0][HOST_W-1:0] window_head_host_i,
    input logic         [RETIRE_LANES-1:0]             retired_q,
    input logic         [   NUM_BANKS-1:0]             open_q,
    input logic         [   NUM_BANKS-1:0][ ROW_W-1:0] row_q,
    input logic         [   NUM_BANKS-1:0][HOST_W-1:0] host_q
);

  // Own record of the open rows, kept from each retirement as it pops
  logic [NUM_BANKS-1:0]             open_reference_q;
  logic [NUM_BANKS-1:0][ ROW_W-1:0] row_reference_q;
  logic [NUM_BANKS-1:0][HOST_W-1:0] host_reference_q;
  logic [NUM_BANKS-1:0]             open_reference_next;
  logic [NUM_BANKS-1:0][ ROW_W-1:0] row_reference_next;
  logic [NUM_BANKS-1:0][HOST_W-1:0] host_reference_next;

  always_comb begin
    open_reference_next = open_reference_q;
    row_reference_next  = row_reference_q;
    host_reference_next = host_reference_q;
    for (int i = 0; i < RETIRE_LANES; i++) begin
      if (window_head_valid_i[i]) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          logic group_match;
          logic bank_match;
          bank_match  = window_head_cmd_i[i].bank == BANK_W'(b);
          group_match = window_head_cmd_i[i].bg == BG_W'(b >> BANK_W);
          unique case (window_head_cmd_i[i].cmd)
            CMD_ACT: begin
              if (group_match && bank_match) begin
                open_reference_next[b] = 1'b1;
                row_reference_next[b]  = window_head_cmd_i[i].row;
                host_reference_next[b] = window_head_host_i[i];
              end
            end
            CMD_PRE: begin
              if (group_match && bank_match) begin
                open_reference_next[b] = 1'b0;
              end
            end
            CMD_PRESB: begin
              if (bank_match) begin
                open_reference_next[b] = 1'b0;
              end
            end
            CMD_PREAB: open_reference_next[b] = 1'b0;
            default:   ;
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_reference_q <= '0;
    end else begin
      open_reference_q <= open_reference_next;
    end
  end

  always_ff @(posedge clk) begin
    row_reference_q  <= row_reference_next;
    host_reference_q <= host_reference_next;
  end

  // The table lags the record by one cycle, so the two agree whenever
  // nothing waits in the table's register
  table_matches_retirements :
  assert property (@(posedge clk) disable iff (!rst_n)
    (retired_q == '0) |-> (open_q == open_reference_q))
  else $error("head table open banks %h, retirements give %h", open_q, open_reference_q);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    row_matches_retirements :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((retired_q == '0) && open_q[b] && open_reference_q[b])
      |-> (row_q[b] == row_reference_q[b]) && (host_q[b] == host_reference_q[b]))
    else
      $error("head table row %h of bank %0d, retirements give %h", row_q[b], b, row_reference_q[b]);
  end

endmodule

bind mch_phy_head mch_phy_head_chk #(.RETIRE_LANES(RETIRE_LANES)) u_chk (.*);
