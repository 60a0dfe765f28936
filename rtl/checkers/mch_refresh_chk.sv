// Assertions on the refresh engine
module mch_refresh_chk
  import mch_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input mch_refresh_cfg_t              regs_ref_cfg_i,
    input logic                          tick_ref_refresh_i,
    input logic                          queue_ref_idle_i,
    input logic                          sched_ref_done_i,
    input mch_ref_req_t                  ref_sched_req_o,
    input logic             [DEBT_W-1:0] ref_regs_debt_o,
    input logic             [DEBT_W-1:0] debt_limit,
    input logic                          active,
    input logic                          round_done,
    input logic             [BANK_W-1:0] bank_q
);

  // Last cycle's values, kept as flops so that every property below is a
  // plain expression that the formal flow can also take
  logic [DEBT_W-1:0] debt_previous_q;
  logic [DEBT_W-1:0] limit_previous_q;
  logic              active_previous_q;
  logic              done_previous_q;
  logic              idle_previous_q;
  logic              same_bank_previous_q;
  logic              limit_lowered_q;
  logic              limit_lowered;
  logic [DEBT_W-1:0] limit_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      debt_previous_q      <= '0;
      limit_previous_q     <= '0;
      active_previous_q    <= 1'b0;
      done_previous_q      <= 1'b0;
      idle_previous_q      <= 1'b0;
      same_bank_previous_q <= 1'b0;
      limit_lowered_q      <= 1'b0;
    end else begin
      debt_previous_q      <= ref_regs_debt_o;
      limit_previous_q     <= debt_limit;
      active_previous_q    <= active;
      done_previous_q      <= sched_ref_done_i;
      idle_previous_q      <= queue_ref_idle_i;
      same_bank_previous_q <= regs_ref_cfg_i.same_bank;
      limit_lowered_q      <= limit_lowered && (ref_regs_debt_o > debt_limit);
    end
  end

  // The debt can sit above the limit only after software lowered the limit
  // under it, and only until enough refreshes have been paid
  assign limit_lowered = limit_lowered_q || (debt_limit < limit_previous_q);

  always_comb begin
    if (regs_ref_cfg_i.debt_limit == '0) begin
      limit_expected = DEBT_W'(1);
    end else if (regs_ref_cfg_i.debt_limit > DEBT_W'(MAX_REFRESH_DEBT)) begin
      limit_expected = DEBT_W'(MAX_REFRESH_DEBT);
    end else begin
      limit_expected = regs_ref_cfg_i.debt_limit;
    end
  end

  // Limit
  limit_clamped :
  assert property (@(posedge clk) disable iff (!rst_n) debt_limit == limit_expected);

  active_needs_enable :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> regs_ref_cfg_i.enable);

  // Debt bound
  debt_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ref_regs_debt_o <= debt_limit) || limit_lowered)
  else $error("refresh debt %0d above limit %0d", ref_regs_debt_o, debt_limit);

  debt_never_above_eight :
  assert property (@(posedge clk) disable iff (!rst_n)
    ref_regs_debt_o <= DEBT_W'(MAX_REFRESH_DEBT));

  debt_grows_to_limit_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ref_regs_debt_o > debt_previous_q) |-> (ref_regs_debt_o <= limit_previous_q));

  debt_steps_by_one :
  assert property (@(posedge clk) disable iff (!rst_n)
    active_previous_q |-> (ref_regs_debt_o == debt_previous_q)
                          || (ref_regs_debt_o == debt_previous_q + DEBT_W'(1))
                          || (ref_regs_debt_o == debt_previous_q - DEBT_W'(1)));

  debt_zero_while_inactive :
  assert property (@(posedge clk) disable iff (!rst_n)
    !active_previous_q |-> (ref_regs_debt_o == '0));

  // A forced refresh must finish within tREFI, or a tick is dropped
  tick_never_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(active && tick_ref_refresh_i && (ref_regs_debt_o >= debt_limit) && !round_done
      && !limit_lowered))
  else $error("refresh tick dropped: forced refresh still pending at the next tREFI");

  // Done
  done_only_with_debt :
  assert property (@(posedge clk) disable iff (!rst_n)
    (active && sched_ref_done_i) |-> (ref_regs_debt_o != '0))
  else $error("refresh done with no debt");

  // Request
  no_request_while_inactive :
  assert property (@(posedge clk) disable iff (!rst_n) ref_sched_req_o.valid |-> active_previous_q);

  request_drops_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) done_previous_q |-> !ref_sched_req_o.valid);

  force_has_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    ref_sched_req_o.force_now |-> ref_sched_req_o.valid);

  payback_only_while_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ref_sched_req_o.valid && !ref_sched_req_o.force_now) |-> idle_previous_q);

  force_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    (active_previous_q && !done_previous_q && (debt_limit == limit_previous_q))
    |-> (ref_sched_req_o.force_now == (ref_regs_debt_o >= debt_limit)));

  force_held_until_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ref_sched_req_o.force_now && !sched_ref_done_i && active && (debt_limit == limit_previous_q))
    |=> ref_sched_req_o.force_now);

  all_bank_follows_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
    ref_sched_req_o.valid |-> (ref_sched_req_o.all_bank == !same_bank_previous_q));

  bank_follows_round :
  assert property (@(posedge clk) disable iff (!rst_n)
    ref_sched_req_o.valid |-> (ref_sched_req_o.bank == bank_q));

endmodule

bind mch_refresh mch_refresh_chk u_chk (.*);
