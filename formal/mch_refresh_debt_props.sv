// Debt accounting, debt bound and refresh interval of mch_refresh
module mch_refresh_debt_props
  import mch_pkg::*;
#(
    parameter int FORCE_BOUND = 2,
    parameter int ROUND_BOUND = 4 * (FORCE_BOUND + 3),
    parameter int TICK_GAP    = 2 * ROUND_BOUND + 4
) (
    input logic                          clk,
    input logic                          rst_n,
    input mch_refresh_cfg_t              regs_ref_cfg_i,
    input mch_rh_cfg_t                   regs_ref_rh_i,
    input logic                          tick_ref_refresh_i,
    input logic                          phy_ref_failed_i,
    input logic                          phy_ref_init_done_i,
    input logic                          sched_ref_done_i,
    input mch_ref_req_t                  ref_sched_req_o,
    input logic             [DEBT_W-1:0] ref_regs_debt_o,
    input logic                          ref_regs_lost_o,
    input logic                          raa_wanted,
    input logic                          tracker_q
);

  localparam int COUNT_W = $clog2(TICK_GAP + 1);
  localparam logic [COUNT_W-1:0] FORCE_WAIT_MAX = COUNT_W'(FORCE_BOUND);
  localparam logic [COUNT_W-1:0] TICK_WAIT_MIN = COUNT_W'(TICK_GAP - 1);
  localparam logic [COUNT_W-1:0] TICK_WAIT_TOP = '1;
  localparam logic [DEBT_W-1:0] DEBT_MAX = DEBT_W'(MAX_REFRESH_DEBT);
  localparam logic [BANK_W-1:0] LAST_BANK = '1;

  // The solver starts from any state, so the first cycle is held in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // Environment: a failed subchannel stays failed until reset
  logic failed_previous_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_previous_q <= 1'b0;
    end else begin
      failed_previous_q <= phy_ref_failed_i;
    end
  end

  failed_held :
  assume property (@(posedge clk) disable iff (!rst_n) !failed_previous_q || phy_ref_failed_i);

  // Reference limit and state
  logic [DEBT_W-1:0] limit;
  logic              active;

  // Environment: the register file delivers the limit as 1 to 8
  assign limit = regs_ref_cfg_i.debt_limit;

  limit_delivered :
  assume property (@(posedge clk) (limit >= DEBT_W'(1)) && (limit <= DEBT_MAX));

  assign active = regs_ref_cfg_i.enable && phy_ref_init_done_i;

  // Scheduler model
  // Like the scheduler, the model registers the request, may place it in the
  // next cycle and answers with a done one cycle after placing. After a place
  // it waits two cycles, as the scheduler does while the REF is in flight.
  // A failed subchannel places nothing, but a REF placed before still
  // completes.
  (* anyseq *) logic place_choice;

  mch_ref_req_t stage_q;
  mch_ref_req_t flight_q;
  logic         place;
  logic         placed_previous_q;

  assign place = stage_q.valid && !flight_q.valid && !placed_previous_q && !phy_ref_failed_i
                 && place_choice;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q           <= '0;
      flight_q          <= '0;
      placed_previous_q <= 1'b0;
    end else begin
      stage_q           <= ref_sched_req_o;
      flight_q          <= place ? stage_q : '0;
      placed_previous_q <= flight_q.valid;
    end
  end

  scheduler_done :
  assume property (@(posedge clk) disable iff (!rst_n) sched_ref_done_i == flight_q.valid);

`ifdef REFRESH_COUNTS_OFF
  // A cover needs only one trace, and a trace with the activation counts off
  // is also a trace with them free. Their 32 counters slow the long timed
  // search past its time limit, so that search holds them off.
  counts_off :
  assume property (@(posedge clk) !regs_ref_rh_i.enable);
`endif

  // Environment: refresh, once turned off, stays off until every REF in
  // flight is done
  logic [2:0] active_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_history_q <= '0;
    end else begin
      active_history_q <= {active_history_q[1:0], active};
    end
  end

  off_long_enough :
  assume property (@(posedge clk) disable iff (!rst_n)
    !(active && !active_history_q[0]) || (active_history_q == '0));

  // Reference round and debt
  // A REFab done pays one refresh. A REFsb done must name the next bank of the
  // round, and the fourth pays one refresh. An RFM done pays nothing. A
  // failed subchannel adds no tick and loses none.
  logic ref_flight;
  logic tick_counted;

  assign tick_counted = active && tick_ref_refresh_i && !phy_ref_failed_i;

  assign ref_flight = flight_q.valid && !flight_q.rfm;

  logic [BANK_W-1:0] round_bank_q;
  logic              refresh_done;
  logic [DEBT_W-1:0] debt_paid;
  logic              tick_added;
  logic              tick_lost;
  logic [DEBT_W-1:0] debt_q;
  logic              lost_q;

  assign refresh_done = active && ref_flight
                        && (flight_q.all_bank || (round_bank_q == LAST_BANK));
  assign debt_paid = debt_q - DEBT_W'(refresh_done && (debt_q != '0));
  assign tick_added = tick_counted && (debt_paid != DEBT_MAX);
  assign tick_lost = tick_counted && (debt_paid == DEBT_MAX);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_bank_q <= '0;
      debt_q       <= '0;
      lost_q       <= 1'b0;
    end else begin
      lost_q <= tick_lost;
      if (!active) begin
        round_bank_q <= '0;
        debt_q       <= '0;
      end else begin
        if (ref_flight && !flight_q.all_bank) begin
          round_bank_q <= round_bank_q + BANK_W'(1);
        end
        debt_q <= debt_paid + DEBT_W'(tick_added);
      end
    end
  end

  // Last cycle's values
  logic [DEBT_W-1:0] limit_previous_q;
  logic              active_previous_q;
  logic              done_previous_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_previous_q  <= DEBT_MAX;
      active_previous_q <= 1'b0;
      done_previous_q   <= 1'b0;
    end else begin
      limit_previous_q  <= limit;
      active_previous_q <= active;
      done_previous_q   <= sched_ref_done_i;
    end
  end

  // Accounting, with no timing asked of the scheduler or the ticks
  debt_matches_reference :
  assert property (@(posedge clk) disable iff (!rst_n) ref_regs_debt_o == debt_q);

  tick_lost_only_at_eight :
  assert property (@(posedge clk) disable iff (!rst_n) ref_regs_lost_o == lost_q);

  debt_never_above_eight :
  assert property (@(posedge clk) disable iff (!rst_n) ref_regs_debt_o <= DEBT_MAX);

  refresh_only_with_debt :
  assert property (@(posedge clk) disable iff (!rst_n) !refresh_done || (debt_q != '0));

  refsb_bank_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(active && ref_flight && !flight_q.all_bank) || (flight_q.bank == round_bank_q));

  round_finished_before_refab :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(active && ref_flight && flight_q.all_bank) || (round_bank_q == '0));

  // Request
  force_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(active_previous_q && !done_previous_q && !failed_previous_q)
    || ((ref_sched_req_o.force_now && !ref_sched_req_o.rfm)
        == (ref_regs_debt_o >= limit_previous_q)));

  force_has_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    !ref_sched_req_o.force_now || ref_sched_req_o.valid);

  request_drops_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) !done_previous_q || !ref_sched_req_o.valid);

  // Failed subchannel
  logic [DEBT_W-1:0] debt_previous_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      debt_previous_q <= '0;
    end else begin
      debt_previous_q <= ref_regs_debt_o;
    end
  end

  failed_asks_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) !failed_previous_q || !ref_sched_req_o.valid);

  failed_debt_never_rises :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(failed_previous_q && active_previous_q) || (ref_regs_debt_o <= debt_previous_q));

`ifdef REFRESH_TIMED
  // Environment: ticks at least TICK_GAP cycles apart
  logic [COUNT_W-1:0] tick_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_wait_q <= TICK_WAIT_TOP;
    end else if (tick_ref_refresh_i) begin
      tick_wait_q <= '0;
    end else if (tick_wait_q != TICK_WAIT_TOP) begin
      tick_wait_q <= tick_wait_q + COUNT_W'(1);
    end
  end

  tick_spacing :
  assume property (@(posedge clk) disable iff (!rst_n)
    !tick_ref_refresh_i || (tick_wait_q >= TICK_WAIT_MIN));

  // Environment: a forced REF is placed within FORCE_BOUND cycles of
  // reaching the scheduler's stage
  logic [COUNT_W-1:0] force_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      force_wait_q <= '0;
    end else if (!(stage_q.valid && stage_q.force_now) || place) begin
      force_wait_q <= '0;
    end else if (force_wait_q != TICK_WAIT_TOP) begin
      force_wait_q <= force_wait_q + COUNT_W'(1);
    end
  end

  forced_refresh_placed :
  assume property (@(posedge clk) disable iff (!rst_n)
    !(stage_q.valid && stage_q.force_now) || place || phy_ref_failed_i
    || (force_wait_q < FORCE_WAIT_MAX));

  // Ceiling of the debt. In normal operation it is the limit plus one. Once
  // the debt is above the limit, it is one above the lowest debt seen since,
  // so the debt may rise by a tick only after it has fallen by a refresh.
  logic [DEBT_W-1:0] ceiling_q;
  logic [DEBT_W-1:0] debt_plus_one;

  assign debt_plus_one = debt_q + DEBT_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ceiling_q <= DEBT_MAX;
    end else if (!active || (debt_q <= limit)) begin
      ceiling_q <= limit + DEBT_W'(1);
    end else if (debt_plus_one < ceiling_q) begin
      ceiling_q <= debt_plus_one;
    end
  end

  // Debt bound with the limit free
  debt_within_ceiling :
  assert property (@(posedge clk) disable iff (!rst_n) ref_regs_debt_o <= ceiling_q);

  tick_never_lost :
  assert property (@(posedge clk) disable iff (!rst_n) !ref_regs_lost_o);

  // Ticks since the last completed refresh. A failed subchannel refreshes
  // nothing and its ticks are not counted.
  logic [DEBT_W:0] ticks_since_refresh_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ticks_since_refresh_q <= '0;
    end else if (!active || refresh_done) begin
      ticks_since_refresh_q <= (DEBT_W + 1)'(tick_counted);
    end else if (tick_counted && (ticks_since_refresh_q != '1)) begin
      ticks_since_refresh_q <= ticks_since_refresh_q + (DEBT_W + 1)'(1);
    end
  end

`ifdef REFRESH_LIMIT_FIXED
  // Environment: the limit changes only while refresh is off
  limit_stable :
  assume property (@(posedge clk) disable iff (!rst_n)
    !active_previous_q || (limit == limit_previous_q));

  // Debt bound and interval with a fixed limit
  debt_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n) ref_regs_debt_o <= limit);

  refresh_within_limit_ticks :
  assert property (@(posedge clk) disable iff (!rst_n) ticks_since_refresh_q <= {1'b0, limit});
`endif
`endif

  // Reachability
`ifndef REFRESH_TIMED
  tick_lost_at_eight :
  cover property (@(posedge clk) disable iff (!rst_n) ref_regs_lost_o);
`endif

  forced_round_same_bank :
  cover property (@(posedge clk) disable iff (!rst_n)
    refresh_done && !flight_q.all_bank && ref_sched_req_o.force_now);

  rfm_inside_round :
  cover property (@(posedge clk) disable iff (!rst_n)
    flight_q.valid && flight_q.rfm && (round_bank_q != '0));

  mode_changed_in_round :
  cover property (@(posedge clk) disable iff (!rst_n)
    refresh_done && !flight_q.all_bank && !regs_ref_cfg_i.same_bank);

  debt_above_lowered_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
    (ref_regs_debt_o > limit + DEBT_W'(1)) && ref_sched_req_o.force_now);

`ifndef REFRESH_COUNTS_OFF
  rfm_from_counts :
  cover property (@(posedge clk) disable iff (!rst_n)
    raa_wanted && ref_sched_req_o.valid && ref_sched_req_o.rfm && !tracker_q);
`endif

  failed_with_refresh_waiting :
  cover property (@(posedge clk) disable iff (!rst_n)
    phy_ref_failed_i && !failed_previous_q && ref_sched_req_o.valid && ref_sched_req_o.force_now
    && tick_ref_refresh_i);

  failed_refresh_completes :
  cover property (@(posedge clk) disable iff (!rst_n)
    phy_ref_failed_i && refresh_done && (debt_q != '0));

  tick_added_above_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
    tick_added && (debt_q >= limit) && (limit == DEBT_W'(2)));

endmodule

bind mch_refresh mch_refresh_debt_props u_props (.*);
