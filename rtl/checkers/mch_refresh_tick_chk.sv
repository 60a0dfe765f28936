// Assertions on the shared refresh tick
module mch_refresh_tick_chk
  import mch_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic [REFI_W-1:0] regs_tick_t_refi_i,
    input logic              regs_tick_enable_i,
    input logic              tick_sub_refresh_o
);

  localparam logic [REFI_W-1:0] SHORTEST_REFI = REFI_W'(SLOTS_PER_CYCLE);

  // Interval in cycles, rounded down and up
  logic [REFI_W-1:0] gap_floor;
  logic [REFI_W-1:0] gap_ceiling;

  assign gap_floor   = regs_tick_t_refi_i >> 2;
  assign gap_ceiling = gap_floor + REFI_W'(regs_tick_t_refi_i[1:0] != '0);

  // The spacing holds only while T_REFI has not changed since the tick was
  // enabled, so a change under a running tick turns the checks off until the
  // tick is disabled again
  logic              enable_previous_q;
  logic [REFI_W-1:0] refi_previous_q;
  logic              steady_q;
  logic              steady;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_previous_q <= 1'b0;
      refi_previous_q   <= '0;
      steady_q          <= 1'b1;
    end else begin
      enable_previous_q <= regs_tick_enable_i;
      refi_previous_q   <= regs_tick_t_refi_i;
      steady_q          <= steady || !regs_tick_enable_i;
    end
  end

  assign steady = steady_q && !(enable_previous_q && (regs_tick_t_refi_i != refi_previous_q))
                  && (regs_tick_t_refi_i >= SHORTEST_REFI);

  // Cycles since the last tick or since the tick was enabled
  logic              ticked_q;
  logic [REFI_W-1:0] cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ticked_q <= 1'b0;
      cycles_q <= '0;
    end else if (!regs_tick_enable_i) begin
      ticked_q <= 1'b0;
      cycles_q <= '0;
    end else if (tick_sub_refresh_o) begin
      ticked_q <= 1'b1;
      cycles_q <= REFI_W'(1);
    end else if (cycles_q != '1) begin
      cycles_q <= cycles_q + REFI_W'(1);
    end
  end

  // DRAM clocks since the tick was enabled, less T_REFI for every tick
  logic [REFI_W:0] ledger_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ledger_q <= '0;
    end else if (!regs_tick_enable_i) begin
      ledger_q <= '0;
    end else begin
      ledger_q <= ledger_q + (REFI_W + 1)'(SLOTS_PER_CYCLE)
                  - (tick_sub_refresh_o ? {1'b0, regs_tick_t_refi_i} : '0);
    end
  end

  // Spacing
  tick_only_when_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) tick_sub_refresh_o |-> enable_previous_q);

  tick_gap_at_least_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
    (steady && regs_tick_enable_i && tick_sub_refresh_o && ticked_q) |-> (cycles_q >= gap_floor))
  else $error("refresh ticks %0d cycles apart, T_REFI %0d", cycles_q, regs_tick_t_refi_i);

  tick_gap_at_most_ceiling :
  assert property (@(posedge clk) disable iff (!rst_n)
    (steady && regs_tick_enable_i) |-> (cycles_q <= gap_ceiling))
  else $error("no refresh tick for %0d cycles, T_REFI %0d", cycles_q, regs_tick_t_refi_i);

  ticks_keep_average :
  assert property (@(posedge clk) disable iff (!rst_n)
    steady |-> (ledger_q < {1'b0, regs_tick_t_refi_i} + (REFI_W + 1)'(SLOTS_PER_CYCLE)));

endmodule

bind mch_refresh_tick mch_refresh_tick_chk u_chk (.*);
