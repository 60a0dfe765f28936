// Assertions on the refresh engine
module mch_refresh_chk
  import mch_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input mch_refresh_cfg_t                            regs_ref_cfg_i,
    input mch_timing_cfg_t                             regs_ref_timing_i,
    input mch_raa_cfg_t                                regs_ref_raa_i,
    input logic                                        tick_ref_refresh_i,
    input logic                                        phy_ref_failed_i,
    input logic                                        tick,
    input logic                                        phy_ref_init_done_i,
    input mch_act_report_t                             phy_ref_act_i,
    input logic                                        queue_ref_idle_i,
    input logic                                        sched_ref_done_i,
    input mch_ref_req_t                                ref_sched_req_o,
    input logic             [NUM_BANKS-1:0]            ref_sched_act_block_o,
    input mch_rfm_t                                    ref_rh_rfm_o,
    input logic             [   DEBT_W-1:0]            ref_regs_debt_o,
    input logic                                        ref_regs_lost_o,
    input logic             [   DEBT_W-1:0]            debt_limit,
    input logic                                        active,
    input logic                                        same_bank,
    input logic                                        round_open_q,
    input logic             [   BANK_W-1:0]            bank_q,
    input logic                                        counting,
    input logic             [NUM_BANKS-1:0][RAA_W-1:0] raa_q,
    input logic             [   DEBT_W-1:0]            debt_q,
    input logic                                        interval_known_q,
    input logic             [   REFI_W-1:0]            since_tick_q,
    input logic             [   REFI_W-1:0]            interval_q,
    input logic             [NUM_BANKS-1:0]            refresh_hold_q,
    input logic             [NUM_BANKS-1:0]            rfm_hold
);

  localparam logic [DEBT_W-1:0] DEBT_MAX = DEBT_W'(MAX_REFRESH_DEBT);
  localparam logic [BANK_W-1:0] LAST_BANK = '1;

  function automatic logic [NUM_BANKS-1:0] block_expected(logic [NUM_BANKS-1:0][RAA_W-1:0] counts,
                                                          logic [RAA_W-1:0] maximum);
    logic [NUM_BANKS-1:0] blocked;
    for (int b = 0; b < NUM_BANKS; b++) begin
      blocked[b] = counts[b] >= maximum;
    end
    return blocked;
  endfunction

  function automatic logic [NUM_BANKS-1:0] block_index(logic [BANK_W-1:0] bank);
    logic [NUM_BANKS-1:0] banks;
    for (int b = 0; b < NUM_BANKS; b++) begin
      banks[b] = BANK_W'(b) == bank;
    end
    return banks;
  endfunction

  logic [BANK_W-1:0] refsb_count_q;
  logic              refresh_done;
  logic [DEBT_W-1:0] debt_paid;
  logic [DEBT_W-1:0] limit_previous_q;
  logic              done_was_rfm;
  logic              ref_done;
  logic              rfm_request;

  // A done belongs to the request of two cycles before
  logic              rfm_d1_q;
  logic              rfm_d2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rfm_d1_q <= 1'b0;
      rfm_d2_q <= 1'b0;
    end else begin
      rfm_d1_q <= ref_sched_req_o.rfm;
      rfm_d2_q <= rfm_d1_q;
    end
  end

  assign done_was_rfm = rfm_d2_q;
  assign ref_done = sched_ref_done_i && !done_was_rfm;
  assign rfm_request = ref_sched_req_o.valid && ref_sched_req_o.rfm;

  // Completed refreshes, counted in the engine's round mode
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refsb_count_q <= '0;
    end else if (!active || !same_bank) begin
      refsb_count_q <= '0;
    end else if (ref_done) begin
      refsb_count_q <= refsb_count_q + BANK_W'(1);
    end
  end

  assign refresh_done = active && ref_done && (!same_bank || (refsb_count_q == LAST_BANK));
  assign debt_paid = ref_regs_debt_o - DEBT_W'(refresh_done && (ref_regs_debt_o != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_previous_q <= DEBT_MAX;
    end else begin
      limit_previous_q <= debt_limit;
    end
  end

  // Limit as delivered by the register file
  limit_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (debt_limit >= DEBT_W'(1)) && (debt_limit <= DEBT_MAX));

  active_needs_enable :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> regs_ref_cfg_i.enable);

  // Debt accounting
  debt_counts_ticks_and_refreshes :
  assert property (@(posedge clk) disable iff (!rst_n) active |=> (ref_regs_debt_o == $past(
      debt_paid
  ) + DEBT_W'($past(
      tick
  ) && ($past(
      debt_paid
  ) != DEBT_MAX))))
  else $error("refresh debt %0d, expected from the last tick and done", ref_regs_debt_o);

  tick_lost_only_at_eight :
  assert property (@(posedge clk) disable iff (!rst_n) ref_regs_lost_o == $past(
      active && tick && (debt_paid == DEBT_MAX)
  ));

  // A failed subchannel takes no tick and asks for no refresh
  failed_takes_no_tick :
  assert property (@(posedge clk) disable iff (!rst_n) phy_ref_failed_i |-> !tick);

  failed_asks_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) phy_ref_failed_i && $past(
      phy_ref_failed_i
  ) |-> !ref_sched_req_o.valid);

  failed_debt_never_rises :
  assert property (@(posedge clk) disable iff (!rst_n)
    (phy_ref_failed_i && active) |=> (ref_regs_debt_o <= $past(
      ref_regs_debt_o
  )));

  debt_never_above_eight :
  assert property (@(posedge clk) disable iff (!rst_n) ref_regs_debt_o <= DEBT_MAX);

  debt_zero_while_inactive :
  assert property (@(posedge clk) disable iff (!rst_n) !active |=> (ref_regs_debt_o == '0));

  // Rounds
  round_mode_held :
  assert property (@(posedge clk) disable iff (!rst_n) round_open_q |-> $stable(same_bank));

  bank_follows_round :
  assert property (@(posedge clk) disable iff (!rst_n) (active && !same_bank) |-> (bank_q == '0));

  refsb_bank_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ref_sched_req_o.valid && !rfm_request && !ref_sched_req_o.all_bank)
      |-> (ref_sched_req_o.bank == bank_q));

  bank_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> (bank_q == refsb_count_q));

  done_only_with_debt :
  assert property (@(posedge clk) disable iff (!rst_n)
    (active && ref_done) |-> (ref_regs_debt_o != '0))
  else $error("refresh done with no debt");

  // Request
  no_request_while_inactive :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ref_sched_req_o.valid && !rfm_request) |-> $past(
      active
  ));

  request_drops_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) sched_ref_done_i |=> !ref_sched_req_o.valid);

  force_has_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    ref_sched_req_o.force_now |-> ref_sched_req_o.valid);

  payback_only_while_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ref_sched_req_o.valid && !ref_sched_req_o.force_now) |-> $past(
      queue_ref_idle_i
  ));

  // A failed subchannel asks for nothing, so it forces nothing either
  force_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    (active && !sched_ref_done_i && !phy_ref_failed_i) |=> ((ref_sched_req_o.force_now && !ref_sched_req_o.rfm)
                                       == (ref_regs_debt_o >= $past(
      debt_limit
  ))));

  // A failure drops a forced refresh that is still waiting
  force_held_until_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ref_sched_req_o.force_now && !rfm_request && !sched_ref_done_i && active && $stable(
      debt_limit
  )) |=> (phy_ref_failed_i || (ref_sched_req_o.force_now && !ref_sched_req_o.rfm)));

  all_bank_follows_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ref_sched_req_o.valid && !rfm_request) |-> (ref_sched_req_o.all_bank == !$past(
      same_bank
  )));

  // Refresh management
  rfm_is_forced :
  assert property (@(posedge clk) disable iff (!rst_n) rfm_request |-> ref_sched_req_o.force_now);

  rfm_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) rfm_request |-> $past(phy_ref_init_done_i));

  rfm_paused_after_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_ref_done_i |=> (!ref_sched_req_o.rfm) [* 5]);

  rfm_reported :
  assert property (@(posedge clk) disable iff (!rst_n) ref_rh_rfm_o.valid == $past(
      sched_ref_done_i && done_was_rfm
  ));

  rfm_report_matches :
  assert property (@(posedge clk) disable iff (!rst_n) ref_rh_rfm_o.valid |-> (
      (ref_rh_rfm_o.all_bank == $past(
      ref_sched_req_o.all_bank, 3
  )) && (ref_rh_rfm_o.bank == $past(
      ref_sched_req_o.bank, 3
  ))));

  // An asked RFM keeps its kind and bank until it is placed. A forced refresh
  // and the pause after any done may come in between, and a failure or a
  // new init drops it.
  logic              rfm_asked_q;
  logic              rfm_asked_all_bank_q;
  logic [BANK_W-1:0] rfm_asked_bank_q;
  logic              rfm_placed;
  int                since_done_q;

  assign rfm_placed = sched_ref_done_i && done_was_rfm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rfm_asked_q          <= 1'b0;
      rfm_asked_all_bank_q <= 1'b0;
      rfm_asked_bank_q     <= '0;
      since_done_q         <= 8;
    end else begin
      if (rfm_placed || phy_ref_failed_i || !phy_ref_init_done_i) begin
        rfm_asked_q <= 1'b0;
      end else if (rfm_request && !rfm_asked_q) begin
        rfm_asked_q          <= 1'b1;
        rfm_asked_all_bank_q <= ref_sched_req_o.all_bank;
        rfm_asked_bank_q     <= ref_sched_req_o.bank;
      end
      since_done_q <= sched_ref_done_i ? 1 : ((since_done_q < 8) ? since_done_q + 1 : since_done_q);
    end
  end

  rfm_kept_until_placed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rfm_asked_q && rfm_request)
      |-> ((ref_sched_req_o.bank == rfm_asked_bank_q)
           && (ref_sched_req_o.all_bank == rfm_asked_all_bank_q)))
  else
    $error(
        "RFM request moved to bank index %0d before the RFM of index %0d was placed",
        ref_sched_req_o.bank,
        rfm_asked_bank_q
    );

  // Only a forced refresh or the pause after a done shows instead of it
  rfm_asked_again :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rfm_asked_q && phy_ref_init_done_i && ref_sched_req_o.valid && !rfm_request)
      |-> (ref_sched_req_o.force_now || (since_done_q <= 5)));

  counts_zero_while_off :
  assert property (@(posedge clk) disable iff (!rst_n) !counting |=> (raa_q == '0));

  block_follows_count :
  assert property (@(posedge clk) disable iff (!rst_n) ref_sched_act_block_o == ($past(
      counting ? block_expected(raa_q, regs_ref_raa_i.max_threshold) : '0
  ) | refresh_hold_q | rfm_hold));

  // RFM lead
  // An RFM is asked for only once no placed ACT has been reported to its
  // banks for the lead. Recovery ACTs also restart the engine's count, so
  // leaving them out here only makes the check weaker.
  localparam int INDICES = 1 << BANK_W;

  int   rcd_cycles;
  int   rfm_lead;
  int   spacing;
  int   index_age_q            [INDICES];
  logic rfm_request_previous_q;

  function automatic int bigger(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // Cycles from an ACT to its earliest column command, for any slot
  assign rcd_cycles = (int'(regs_ref_timing_i.t_rcd) + SLOTS_PER_CYCLE - 1) / SLOTS_PER_CYCLE;

  always_comb begin
    spacing = int'(regs_ref_timing_i.t_cwl) + BEATS_PER_BURST / 2 + int'(regs_ref_timing_i.t_wtr_l);
    spacing = bigger(spacing, int'(regs_ref_timing_i.t_rtw));
    spacing = bigger(spacing, int'(regs_ref_timing_i.t_ccd_l_wr));
    spacing = bigger(spacing, int'(regs_ref_timing_i.t_ccd_l));
    rfm_lead = rcd_cycles + (spacing + 3) / 4 + 2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_age_q <= '{default: 1 << 20};
      rfm_request_previous_q <= 1'b0;
    end else begin
      for (int i = 0; i < INDICES; i++) begin
        if (phy_ref_act_i.valid && !phy_ref_act_i.replayed && (phy_ref_act_i.bank == BANK_W'(i))) begin
          index_age_q[i] <= 0;
        end else if (index_age_q[i] < (1 << 20)) begin
          index_age_q[i] <= index_age_q[i] + 1;
        end
      end
      rfm_request_previous_q <= rfm_request;
    end
  end

  function automatic int youngest_act(logic all_bank, logic [BANK_W-1:0] bank);
    int age;
    age = all_bank ? (1 << 20) : index_age_q[bank];
    for (int i = 0; i < INDICES; i++) begin
      if (all_bank && (index_age_q[i] < age)) begin
        age = index_age_q[i];
      end
    end
    return age;
  endfunction

  // The banks of an RFM stay held from its lead until it is placed
  function automatic logic [NUM_BANKS-1:0] rfm_banks(logic all_bank, logic [BANK_W-1:0] bank);
    logic [NUM_BANKS-1:0] banks;
    for (int b = 0; b < NUM_BANKS; b++) begin
      banks[b] = all_bank || (BANK_W'(b) == bank);
    end
    return banks;
  endfunction

  rfm_banks_held :
  assert property (@(posedge clk) disable iff (!rst_n) rfm_request |-> ((rfm_hold & rfm_banks(
      ref_sched_req_o.all_bank, ref_sched_req_o.bank
  )) == rfm_banks(
      ref_sched_req_o.all_bank, ref_sched_req_o.bank
  )));

  rfm_after_lead :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rfm_request && !rfm_request_previous_q)
      |-> (youngest_act(
      ref_sched_req_o.all_bank, ref_sched_req_o.bank
  ) > rfm_lead))
  else
    $error(
        "RFM asked for %0d cycles after an ACT to its banks, lead %0d",
        youngest_act(
            ref_sched_req_o.all_bank, ref_sched_req_o.bank
        ),
        rfm_lead
    );

  // ACT hold ahead of a forced refresh
  function automatic logic [NUM_BANKS-1:0] banks_from(logic [BANK_W-1:0] bank);
    logic [NUM_BANKS-1:0] banks;
    for (int b = 0; b < NUM_BANKS; b++) begin
      banks[b] = BANK_W'(b) >= bank;
    end
    return banks;
  endfunction

  logic                 forced;
  logic                 forced_previous_q;
  logic                 steady;
  int                   ahead_run_q;
  int                   hold_run_q;
  int                   steady_run_q;
  logic [    NCK_W-1:0] t_rcd_previous_q;
  logic [   DEBT_W-1:0] debt_previous_q;
  logic [NUM_BANKS-1:0] hold_d1_q;
  logic [NUM_BANKS-1:0] hold_d2_q;
  logic [NUM_BANKS-1:0] hold_d3_q;
  logic [BANK_ID_W-1:0] act_bank;

  assign forced = active && !phy_ref_failed_i && (debt_q >= debt_limit);
  assign act_bank = {phy_ref_act_i.bg, phy_ref_act_i.bank};

  // Conditions under which the next tick is predicted and will force
  assign steady = active && !phy_ref_failed_i && interval_known_q
                  && (debt_q + DEBT_W'(1) >= debt_limit) && (debt_q == debt_previous_q)
                  && (debt_limit == limit_previous_q) && (regs_ref_timing_i.t_rcd == t_rcd_previous_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forced_previous_q <= 1'b0;
      t_rcd_previous_q  <= '0;
      debt_previous_q   <= '0;
      ahead_run_q       <= 0;
      hold_run_q        <= 0;
      steady_run_q      <= 0;
      hold_d1_q         <= '0;
      hold_d2_q         <= '0;
      hold_d3_q         <= '0;
    end else begin
      forced_previous_q <= forced;
      t_rcd_previous_q  <= regs_ref_timing_i.t_rcd;
      debt_previous_q   <= debt_q;
      ahead_run_q       <= ((refresh_hold_q != '0) && !forced_previous_q) ? ahead_run_q + 1 : 0;
      hold_run_q        <= (refresh_hold_q != '0) ? hold_run_q + 1 : 0;
      steady_run_q      <= steady ? steady_run_q + 1 : 0;
      hold_d1_q         <= refresh_hold_q;
      hold_d2_q         <= hold_d1_q;
      hold_d3_q         <= hold_d2_q;
    end
  end

  // Before the force, the hold lasts from one cycle before the lead until
  // one cycle after a tick that is a cycle late
  hold_ahead_is_short :
  assert property (@(posedge clk) disable iff (!rst_n) ahead_run_q <= rcd_cycles + 3)
  else $error("ACTs held %0d cycles ahead of a refresh tick, lead %0d", ahead_run_q, rcd_cycles);

  hold_needs_force :
  assert property (@(posedge clk) disable iff (!rst_n) (refresh_hold_q != '0) |-> $past(
      active && (debt_q + DEBT_W'(1) >= debt_limit)
  ));

  hold_covers_refresh_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
    (refresh_hold_q != '0) |-> (refresh_hold_q == $past(
      same_bank ? banks_from(bank_q) : '1
  )));

  // While refreshes are forced, the banks still to be refreshed in the round
  // stay held
  held_while_forced :
  assert property (@(posedge clk) disable iff (!rst_n) forced_previous_q |-> (refresh_hold_q != '0));

  // A forcing tick within a cycle of its prediction finds the hold in place
  // for at least the lead, so every ACT placed after the hold began would
  // have met the force before its column command
  held_before_forcing_tick :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tick && (since_tick_q + REFI_W'(1) >= interval_q) && (since_tick_q <= interval_q + REFI_W'(1))
      && (steady_run_q > rcd_cycles + 2) && (rcd_cycles > 0))
      |-> ((refresh_hold_q != '0) && (hold_run_q + 1 >= rcd_cycles)))
  else $error("forcing tick with the ACTs held for %0d cycles, lead %0d", hold_run_q, rcd_cycles);

  // The ACTs that the scheduler places reach the report three cycles after
  // the hold. Recovery ACTs are never held.
  no_act_into_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (phy_ref_act_i.valid && !phy_ref_act_i.replayed)
      |-> !hold_d3_q[act_bank])
  else $error("ACT to bank %0d placed while a forced refresh held it", $sampled(act_bank));

  // A placed ACT must not take its bank past the maximum. Recovery ACTs are
  // never held and may.
  placed_act_below_maximum :
  assert property (@(posedge clk) disable iff (!rst_n)
    (counting && phy_ref_act_i.valid && !phy_ref_act_i.replayed)
      |-> (raa_q[{phy_ref_act_i.bg, phy_ref_act_i.bank}] < regs_ref_raa_i.max_threshold))
  else
    $error(
        "ACT placed to bank %0d with its activation count %0d at the maximum %0d",
        {
          phy_ref_act_i.bg, phy_ref_act_i.bank
        },
        raa_q[{
          phy_ref_act_i.bg, phy_ref_act_i.bank
        }],
        regs_ref_raa_i.max_threshold
    );

  // Debt bound and refresh interval of the timed refresh proof. The proof's
  // scheduler finishes a forced refresh before the next tick. In the
  // controller a slow scheduler or a short T_REFI may lose ticks by design,
  // so we check these only while no tick has come with the debt that the
  // tick before it left at or above the limit still unpaid (an overrun).
  logic              due_at_tick_q;
  logic              done_since_tick_q;
  logic              overrun_q;
  logic              active_previous_q;
  logic              limit_moved_q;
  logic              limit_moved;
  logic [DEBT_W-1:0] debt_next;
  logic [DEBT_W-1:0] ceiling_q;
  logic [  DEBT_W:0] ticks_since_refresh_q;

  assign debt_next = debt_paid + DEBT_W'(tick && (debt_paid != DEBT_MAX));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_at_tick_q     <= 1'b0;
      done_since_tick_q <= 1'b0;
      overrun_q         <= 1'b0;
    end else if (!active) begin
      due_at_tick_q     <= 1'b0;
      done_since_tick_q <= 1'b0;
      overrun_q         <= 1'b0;
    end else if (tick) begin
      due_at_tick_q     <= debt_next >= debt_limit;
      done_since_tick_q <= 1'b0;
      overrun_q         <= overrun_q || (due_at_tick_q && !done_since_tick_q && !refresh_done);
    end else if (refresh_done) begin
      done_since_tick_q <= 1'b1;
    end
  end

  // Limit held since refresh was turned on
  assign limit_moved = limit_moved_q || (active_previous_q && (debt_limit != limit_previous_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_previous_q <= 1'b0;
      limit_moved_q     <= 1'b0;
    end else begin
      active_previous_q <= active;
      if (!active) begin
        limit_moved_q <= 1'b0;
      end else if (limit_moved) begin
        limit_moved_q <= 1'b1;
      end
    end
  end

  // The limit plus one, and once the debt is above a lowered limit, the
  // lowest debt seen since plus one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ceiling_q <= DEBT_MAX;
    end else if (!active || (ref_regs_debt_o <= debt_limit)) begin
      ceiling_q <= debt_limit + DEBT_W'(1);
    end else if (ref_regs_debt_o + DEBT_W'(1) < ceiling_q) begin
      ceiling_q <= ref_regs_debt_o + DEBT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ticks_since_refresh_q <= '0;
    end else if (!active || refresh_done) begin
      ticks_since_refresh_q <= (DEBT_W + 1)'(active && tick);
    end else if (tick && (ticks_since_refresh_q != '1)) begin
      ticks_since_refresh_q <= ticks_since_refresh_q + (DEBT_W + 1)'(1);
    end
  end

  debt_within_ceiling :
  assert property (@(posedge clk) disable iff (!rst_n) !overrun_q |-> ref_regs_debt_o <= ceiling_q)
  else $error("refresh debt %0d above its ceiling %0d", ref_regs_debt_o, ceiling_q);

  tick_never_lost :
  assert property (@(posedge clk) disable iff (!rst_n) ref_regs_lost_o |-> overrun_q);

  debt_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    (active && !overrun_q && !limit_moved) |-> ref_regs_debt_o <= debt_limit)
  else $error("refresh debt %0d above limit %0d", ref_regs_debt_o, debt_limit);

  refresh_within_limit_ticks :
  assert property (@(posedge clk) disable iff (!rst_n)
    (active && !overrun_q && !limit_moved) |-> ticks_since_refresh_q <= {1'b0, debt_limit});

endmodule

bind mch_refresh mch_refresh_chk u_chk (.*);
