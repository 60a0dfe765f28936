// tREFI tick shared by every subchannel
module mch_refresh_tick
  import mch_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic [REFI_W-1:0] regs_tick_t_refi_i,
    input  logic              regs_tick_enable_i,
    output logic              tick_sub_refresh_o
);

  localparam int ELAPSED_W = REFI_W + 2;
  localparam logic [ELAPSED_W-1:0] NCK_PER_CYCLE = ELAPSED_W'(SLOTS_PER_CYCLE);

  logic [   REFI_W-1:0] elapsed_q;
  logic [ELAPSED_W-1:0] elapsed_next;
  logic [ELAPSED_W-1:0] overshoot;
  logic                 interval_done;
  logic                 tick_q;

  // DRAM clocks since the last tick, carrying the remainder past it so the
  // average interval is exactly t_refi
  assign elapsed_next  = ELAPSED_W'(elapsed_q) + NCK_PER_CYCLE;
  assign overshoot     = elapsed_next - ELAPSED_W'(regs_tick_t_refi_i);
  assign interval_done = !overshoot[ELAPSED_W-1];

  // An interval shorter than one cycle ticks every cycle and keeps no
  // remainder, so the counter cannot run away
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elapsed_q <= '0;
    end else if (!regs_tick_enable_i) begin
      elapsed_q <= '0;
    end else if (!interval_done) begin
      elapsed_q <= REFI_W'(elapsed_next);
    end else if (overshoot < ELAPSED_W'(regs_tick_t_refi_i)) begin
      elapsed_q <= REFI_W'(overshoot);
    end else begin
      elapsed_q <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_q <= 1'b0;
    end else begin
      tick_q <= regs_tick_enable_i && interval_done;
    end
  end

  assign tick_sub_refresh_o = tick_q;

endmodule
