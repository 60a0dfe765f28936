// Cover points of the register file
module mch_regs_cov
  import mch_pkg::*;
#(
    parameter  int NUM_CHANNELS = 2,
    localparam int NUM_SUBCH    = NUM_CHANNELS * SUBCH_PER_CHANNEL
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            refresh_enable_q,
    input logic            [   DEBT_W-1:0] debt_limit_q,
    input mch_sub_status_t [NUM_SUBCH-1:0] sub_regs_status_i
);

  logic [NUM_SUBCH-1:0] debt_full;

  for (genvar sub = 0; sub < NUM_SUBCH; sub++) begin : g_debt
    assign debt_full[sub] = sub_regs_status_i[sub].refresh_debt == DEBT_W'(MAX_REFRESH_DEBT);
  end

  // A written debt limit of 0 reaches the refresh engine as 8, so it is seen
  // here, as the stored value with some subchannel postponed to the full debt
  c_debt_limit_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
      refresh_enable_q && (debt_limit_q == '0) && (|debt_full));

endmodule

bind mch_regs mch_regs_cov #(.NUM_CHANNELS(NUM_CHANNELS)) u_cov (.*);
