// Refresh debt bound of one subchannel, checked where the scheduler's hold is seen
module mch_refresh_debt_chk
  import mch_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input mch_refresh_cfg_t              refresh_cfg_q,
    input logic                          phy_init_done,
    input logic                          phy_sched_hold,
    input logic                          sched_stall,
    input logic             [DEBT_W-1:0] ref_regs_debt
);

  localparam logic [DEBT_W-1:0] DEBT_MAX = DEBT_W'(MAX_REFRESH_DEBT);

  logic              active;
  logic              blocked;
  logic [DEBT_W-1:0] debt_limit;
  logic [DEBT_W-1:0] ceiling_q;

  assign debt_limit = refresh_cfg_q.debt_limit;
  assign active = refresh_cfg_q.enable && phy_init_done;

  // Cycles in which the scheduler places nothing, so no refresh either. The
  // stall carries the settle after a timing write as well as the PHY's own.
  assign blocked = !phy_init_done || phy_sched_hold || sched_stall;

  // Ceiling of the debt
  // Within the limit, a tick that comes while the forced refresh waits may
  // take the debt one above it. While refreshes cannot be placed (a recovery
  // holds the scheduler) every tick is added and nothing bounds the debt but
  // eight. Above the limit, whether it was lowered under the debt or the debt
  // grew during a hold, the debt may rise at most one above the lowest debt
  // seen since, so it must be paid back and not grow again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ceiling_q <= DEBT_MAX;
    end else if (!active || (ref_regs_debt <= debt_limit)) begin
      ceiling_q <= debt_limit + DEBT_W'(1);
    end else if (blocked) begin
      ceiling_q <= DEBT_MAX;
    end else if (ref_regs_debt + DEBT_W'(1) < ceiling_q) begin
      ceiling_q <= ref_regs_debt + DEBT_W'(1);
    end
  end

  debt_above_limit_only_while_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) ref_regs_debt <= ceiling_q)
  else $error("refresh debt %0d above %0d with limit %0d, though refreshes could be placed",
              ref_regs_debt, ceiling_q, debt_limit);

endmodule

bind mch_subchannel mch_refresh_debt_chk u_debt_chk (.*);
