// Refresh debt and refresh management of one subchannel. Every tick adds a
// refresh to the debt and every completed refresh (one REFab, or a round of
// REFsb over the four bank indices) takes one away. While the queues hold
// requests the debt grows up to the limit, from there refreshes are forced,
// and while the queues are idle the debt is paid back one refresh at a time.
// Beside the debt we keep a rolling activation count per bank and ask for an
// RFM when a count passes its threshold or the row-hammer tracker wants one,
// after forced refreshes and before idle payback. We also time the ticks and
// hold new ACTs to the banks of a forced refresh from T_RCD ahead of the tick
// until their REF, since a row opened later would be closed unused. An RFM
// holds its banks' ACTs at once but is asked for only after a lead, so that
// the row whose ACT called for it gets its RD or WR first.
module mch_refresh
  import mch_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  mch_refresh_cfg_t                 regs_ref_cfg_i,
    input  mch_timing_cfg_t                  regs_ref_timing_i,
    input  mch_rh_cfg_t                      regs_ref_rh_i,
    input  mch_raa_cfg_t                     regs_ref_raa_i,
    input  logic                             tick_ref_refresh_i,
    input  logic                             phy_ref_init_done_i,
    input  logic                             phy_ref_failed_i,
    input  mch_act_report_t                  phy_ref_act_i,
    input  logic                             queue_ref_idle_i,
    input  logic                             sched_ref_done_i,
    input  mch_rfm_t                         rh_ref_rfm_req_i,
    output mch_ref_req_t                     ref_sched_req_o,
    output logic             [NUM_BANKS-1:0] ref_sched_act_block_o,
    output mch_rfm_t                         ref_rh_rfm_o,
    output logic             [   DEBT_W-1:0] ref_regs_debt_o,
    output logic                             ref_regs_lost_o
);

  localparam logic [DEBT_W-1:0] DEBT_MAX = DEBT_W'(MAX_REFRESH_DEBT);
  localparam logic [BANK_W-1:0] LAST_BANK = '1;
  localparam logic [RAA_W-1:0] RAA_MAX = '1;

  // RFM requests wait this many cycles after a done, for the tracker and the
  // count flags to catch up with it
  localparam int RFM_PAUSE = 5;
  localparam int PAUSE_W = $clog2(RFM_PAUSE + 1);

  logic         [DEBT_W-1:0] debt_limit;
  logic                      active;
  logic                      same_bank;
  logic                      round_done;
  logic                      round_open_next;
  logic         [DEBT_W-1:0] debt_paid;
  logic                      tick_taken;
  logic                      tick_lost;
  logic         [DEBT_W-1:0] debt_next;
  logic                      force_next;
  logic                      request_next;
  logic         [BANK_W-1:0] bank_next;

  logic         [DEBT_W-1:0] debt_q;
  logic         [BANK_W-1:0] bank_q;
  logic                      round_open_q;
  logic                      round_same_bank_q;
  logic                      lost_q;
  mch_ref_req_t              request_q;

  // The register file delivers a written 0, or anything above eight, as eight
  assign debt_limit = regs_ref_cfg_i.debt_limit;

  assign active = regs_ref_cfg_i.enable && phy_ref_init_done_i;

  // A failed subchannel takes no tick, loses none and asks for no refresh
  logic tick;
  assign tick = tick_ref_refresh_i && !phy_ref_failed_i;

  // Which request a done belongs to
  // The scheduler registers the request and places from that copy, so a
  // done belongs to the request we drove two cycles before it.
  mch_ref_req_t request_d1_q;
  mch_ref_req_t request_d2_q;
  logic         tracker_q;
  logic         tracker_d1_q;
  logic         tracker_d2_q;
  logic         refresh_done;
  logic         rfm_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_d1_q <= '0;
      request_d2_q <= '0;
      tracker_d1_q <= 1'b0;
      tracker_d2_q <= 1'b0;
    end else begin
      request_d1_q <= request_q;
      request_d2_q <= request_d1_q;
      tracker_d1_q <= tracker_q;
      tracker_d2_q <= tracker_d1_q;
    end
  end

  assign refresh_done = sched_ref_done_i && !request_d2_q.rfm;
  assign rfm_done = sched_ref_done_i && request_d2_q.rfm;

  // Round mode
  // CTRL.REFRESH_SAME_BANK is taken only while no round is open. A round opens
  // with its first request and closes with its last done, so every done is
  // counted in the mode that its REF was asked for, even when the request was
  // withdrawn after the scheduler had taken it.
  logic rfm_chosen;

  assign same_bank = round_open_q ? round_same_bank_q : regs_ref_cfg_i.same_bank;
  assign round_done = refresh_done && (!same_bank || (bank_q == LAST_BANK));
  assign round_open_next = active && !round_done
                           && (round_open_q || (request_next && !rfm_chosen) || refresh_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_open_q <= 1'b0;
    end else if (round_open_q != round_open_next) begin
      round_open_q <= round_open_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_same_bank_q <= 1'b0;
    end else if (!round_open_q) begin
      round_same_bank_q <= regs_ref_cfg_i.same_bank;
    end
  end

  // Debt update
  // A tick is added whenever the debt has room, also above a lowered limit
  // and while a forced refresh waits. Only a tick that finds eight is lost.
  assign debt_paid  = debt_q - DEBT_W'(round_done && (debt_q != '0));
  assign tick_taken = tick && (debt_paid != DEBT_MAX);
  assign tick_lost  = active && tick && (debt_paid == DEBT_MAX);
  assign debt_next  = debt_paid + DEBT_W'(tick_taken);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      debt_q <= '0;
    end else if (!active) begin
      debt_q <= '0;
    end else if (round_done || tick_taken) begin
      debt_q <= debt_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q <= 1'b0;
    end else if (lost_q || tick_lost) begin
      lost_q <= tick_lost;
    end
  end

  // REFsb bank index within the round
  always_comb begin
    if (!active || !same_bank) begin
      bank_next = '0;
    end else begin
      bank_next = bank_q + BANK_W'(refresh_done);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q <= '0;
    end else if (bank_q != bank_next) begin
      bank_q <= bank_next;
    end
  end

  // Rolling activation counts
  // An ACT is counted first and the done of the same cycle lowers the sum, so
  // the count never misses an ACT and never goes below zero.
  logic                            counting;
  logic [NUM_BANKS-1:0][RAA_W-1:0] raa_q;
  logic [NUM_BANKS-1:0][RAA_W-1:0] raa_next;
  logic [NUM_BANKS-1:0]            over_q;
  logic [NUM_BANKS-1:0]            block_q;
  logic [    RAA_W-1:0]            raa_decrement;

  assign counting = regs_ref_rh_i.enable && phy_ref_init_done_i;
  assign raa_decrement = request_d2_q.rfm ? regs_ref_raa_i.initial_threshold
                                          : regs_ref_raa_i.ref_decrement;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic [RAA_W-1:0] raised;
      logic             activated;
      logic             covered;
      activated = phy_ref_act_i.valid && ({phy_ref_act_i.bg, phy_ref_act_i.bank} == BANK_ID_W'(b));
      covered = sched_ref_done_i && (request_d2_q.all_bank || (request_d2_q.bank == BANK_W'(b)));
      raised = raa_q[b] + RAA_W'(activated && (raa_q[b] != RAA_MAX));
      if (!counting) begin
        raa_next[b] = '0;
      end else if (!covered) begin
        raa_next[b] = raised;
      end else if (raised > raa_decrement) begin
        raa_next[b] = raised - raa_decrement;
      end else begin
        raa_next[b] = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raa_q <= '0;
    end else if (counting || (raa_q != '0)) begin
      raa_q <= raa_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      over_q  <= '0;
      block_q <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        over_q[b]  <= counting && (raa_q[b] >= regs_ref_raa_i.initial_threshold);
        block_q[b] <= counting && (raa_q[b] >= regs_ref_raa_i.max_threshold);
      end
    end
  end

  // RFM wanted by the counts
  // A bank at the maximum goes first, because its ACTs are held, then the
  // lowest bank over the threshold.
  logic                 raa_wanted;
  logic [BANK_ID_W-1:0] raa_bank;

  assign raa_wanted = (|over_q) || (|block_q);

  always_comb begin
    raa_bank = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (over_q[b]) begin
        raa_bank = BANK_ID_W'(b);
      end
    end
    if (|block_q) begin
      for (int b = NUM_BANKS - 1; b >= 0; b--) begin
        if (block_q[b]) begin
          raa_bank = BANK_ID_W'(b);
        end
      end
    end
  end

  // RFM source
  // The tracker and the counts take turns when both want one. Tracker
  // requests are served even with RH_CTRL.ENABLE clear, so a row that was
  // hot at the time is not held for good.
  logic [PAUSE_W-1:0] pause_q;
  logic               last_tracker_q;
  logic               tracker_wanted;
  logic               rfm_wanted;
  logic               take_tracker;
  logic [ BANK_W-1:0] rfm_bank;
  logic               rfm_all_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pause_q <= '0;
    end else if (sched_ref_done_i) begin
      pause_q <= PAUSE_W'(RFM_PAUSE - 1);
    end else if (pause_q != '0) begin
      pause_q <= pause_q - PAUSE_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_tracker_q <= 1'b0;
    end else if (rfm_done) begin
      last_tracker_q <= tracker_d2_q;
    end
  end

  // Chosen RFM
  // Once an RFM is chosen its banks are held and then closed, so we keep its
  // source, kind and bank until it is placed. A count that passes its
  // threshold in a lower bank, or the other source's turn, would otherwise
  // move the request to banks that nobody has closed. A forced refresh still
  // goes first, and the same RFM is asked for again after it.
  logic              rfm_kept_q;
  logic              rfm_kept_all_bank_q;
  logic [BANK_W-1:0] rfm_kept_bank_q;
  logic              rfm_kept_tracker_q;
  logic              rfm_kept;
  logic              rfm_new;

  assign rfm_kept = rfm_kept_q && phy_ref_init_done_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rfm_kept_q <= 1'b0;
    end else if (rfm_done || phy_ref_failed_i || !phy_ref_init_done_i) begin
      rfm_kept_q <= 1'b0;
    end else if (rfm_new) begin
      rfm_kept_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rfm_kept_all_bank_q <= 1'b0;
      rfm_kept_bank_q     <= '0;
      rfm_kept_tracker_q  <= 1'b0;
    end else if (rfm_new) begin
      rfm_kept_all_bank_q <= rfm_all_bank;
      rfm_kept_bank_q     <= rfm_bank;
      rfm_kept_tracker_q  <= take_tracker;
    end
  end

  assign tracker_wanted = phy_ref_init_done_i && rh_ref_rfm_req_i.valid;
  assign rfm_wanted = (rfm_kept || tracker_wanted || raa_wanted) && (pause_q == '0);

  always_comb begin
    if (rfm_kept) begin
      take_tracker = rfm_kept_tracker_q;
      rfm_bank     = rfm_kept_bank_q;
      rfm_all_bank = rfm_kept_all_bank_q;
    end else begin
      take_tracker = tracker_wanted && (!raa_wanted || !last_tracker_q);
      rfm_bank     = take_tracker ? rh_ref_rfm_req_i.bank : raa_bank[BANK_W-1:0];
      rfm_all_bank = regs_ref_rh_i.rfm_all_bank;
    end
  end

  // RFM lead
  // A forced request stops the RD and WR of its banks at once. So we ask for
  // the RFM only once no ACT has been driven to them for ceil(T_RCD/4), plus
  // the longest column spacing that other traffic can put in front of the
  // row's RD or WR, plus two cycles for a change of mode. Until then its
  // banks take no new ACT but keep their RD and WR.
  localparam int LEAD_W = NCK_W;
  localparam int SPACING_W = NCK_W + 2;
  localparam int INDICES = 1 << BANK_W;
  localparam logic [SPACING_W-1:0] ROUNDING = SPACING_W'(SLOTS_PER_CYCLE - 1);

  logic [SPACING_W-1:0]             write_to_read;
  logic [SPACING_W-1:0]             spacing;
  logic [SPACING_W-1:0]             rcd_cycles;
  logic [SPACING_W-1:0]             spacing_cycles;
  logic [   LEAD_W-1:0]             lead_next;
  logic [   LEAD_W-1:0]             lead_q;
  logic [  INDICES-1:0][LEAD_W-1:0] lead_left_q;
  logic [  INDICES-1:0]             index_quiet;
  logic                             rfm_lead_done;

  always_comb begin
    write_to_read = SPACING_W'(regs_ref_timing_i.t_cwl) + SPACING_W'(BEATS_PER_BURST / 2)
                    + SPACING_W'(regs_ref_timing_i.t_wtr_l);
    spacing = SPACING_W'(regs_ref_timing_i.t_rtw);
    if (write_to_read > spacing) begin
      spacing = write_to_read;
    end
    if (SPACING_W'(regs_ref_timing_i.t_ccd_l_wr) > spacing) begin
      spacing = SPACING_W'(regs_ref_timing_i.t_ccd_l_wr);
    end
    if (SPACING_W'(regs_ref_timing_i.t_ccd_l) > spacing) begin
      spacing = SPACING_W'(regs_ref_timing_i.t_ccd_l);
    end
  end

  assign rcd_cycles = (SPACING_W'(regs_ref_timing_i.t_rcd) + ROUNDING) >> $clog2(SLOTS_PER_CYCLE);
  assign spacing_cycles = (spacing + ROUNDING) >> $clog2(SLOTS_PER_CYCLE);
  assign lead_next = LEAD_W'(rcd_cycles + spacing_cycles + SPACING_W'(2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_q <= '0;
    end else if (lead_q != lead_next) begin
      lead_q <= lead_next;
    end
  end

  // Cycles left of the lead for each bank index, restarted by every ACT to
  // it, recovery ACTs included
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_left_q <= '0;
    end else begin
      for (int i = 0; i < INDICES; i++) begin
        if (phy_ref_act_i.valid && (phy_ref_act_i.bank == BANK_W'(i))) begin
          lead_left_q[i] <= lead_q;
        end else if (lead_left_q[i] != '0) begin
          lead_left_q[i] <= lead_left_q[i] - LEAD_W'(1);
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < INDICES; i++) begin
      index_quiet[i] = lead_left_q[i] == '0;
    end
  end

  // ACTs placed before the hold reach the report up to three cycles after
  // it, so the lead is judged only from then on
  localparam int SETTLE = 3;

  logic [1:0] settle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (rfm_new) begin
      settle_q <= 2'(SETTLE);
    end else if (settle_q != '0) begin
      settle_q <= settle_q - 2'd1;
    end
  end

  assign rfm_lead_done = rfm_kept && (settle_q == '0)
                         && (rfm_all_bank ? (&index_quiet) : index_quiet[rfm_bank]);

  // Request to the scheduler
  // It drops for at least the cycle after each done, so the queues are looked
  // at again before the next refresh. A forced refresh goes before an RFM,
  // and an RFM before idle payback. While an RFM waits for its lead nothing
  // is asked for, unless a refresh is forced.
  logic refresh_wanted;
  logic refresh_forced;
  logic rfm_leading;
  logic request_open;

  assign force_next = debt_next >= debt_limit;
  assign refresh_wanted = active && (debt_next != '0) && (queue_ref_idle_i || force_next);
  assign refresh_forced = refresh_wanted && force_next;
  assign rfm_chosen = !refresh_forced && rfm_wanted;
  assign rfm_leading = rfm_chosen && !rfm_lead_done;
  assign request_open = !phy_ref_failed_i && !sched_ref_done_i;
  assign request_next = request_open && (refresh_wanted || rfm_wanted) && !rfm_leading;
  assign rfm_new = request_open && rfm_chosen && !rfm_kept;

  // Banks of the chosen RFM, held from its choice until it is placed. They
  // are decoded from the kept flops, because a register of their own would
  // put 32 more loads on the failed flag, which is on the latest path of the
  // read queue.
  logic [NUM_BANKS-1:0] rfm_hold;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      rfm_hold[b] = rfm_kept_q && (rfm_kept_all_bank_q || (BANK_W'(b) == rfm_kept_bank_q));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= '0;
      tracker_q <= 1'b0;
    end else begin
      request_q.valid     <= request_next;
      request_q.force_now <= request_next && (refresh_forced || rfm_chosen);
      request_q.rfm       <= request_next && rfm_chosen;
      request_q.all_bank  <= rfm_chosen ? rfm_all_bank : !same_bank;
      request_q.bank      <= rfm_chosen ? rfm_bank : bank_next;
      tracker_q           <= request_next && rfm_chosen && take_tracker;
    end
  end

  // RFM report to the tracker, one cycle after the done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_rh_rfm_o <= '0;
    end else if (rfm_done || ref_rh_rfm_o.valid) begin
      ref_rh_rfm_o.valid    <= rfm_done;
      ref_rh_rfm_o.all_bank <= request_d2_q.all_bank;
      ref_rh_rfm_o.bg       <= '0;
      ref_rh_rfm_o.bank     <= request_d2_q.bank;
    end
  end

  // Hold lead
  // Cycles from an ACT to its earliest column command, ceil(T_RCD/4), plus
  // one. Timing registers change only while the controller is idle.
  localparam int AHEAD_W = NCK_W - 1;

  logic [AHEAD_W-1:0] hold_ahead_next;
  logic [AHEAD_W-1:0] hold_ahead_q;

  assign hold_ahead_next = AHEAD_W'(rcd_cycles + SPACING_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_ahead_q <= '0;
    end else if (hold_ahead_q != hold_ahead_next) begin
      hold_ahead_q <= hold_ahead_next;
    end
  end

  // Tick interval
  // The tick is common to all subchannels and its spacing varies by at most
  // one cycle, so the last interval tells when the next tick comes. Until two
  // ticks have been seen, or when a tick is late, nothing is predicted.
  localparam int INTERVAL_W = REFI_W;
  localparam logic [INTERVAL_W-1:0] INTERVAL_MAX = '1;

  logic                  tick_seen_q;
  logic                  interval_known_q;
  logic [INTERVAL_W-1:0] since_tick_q;
  logic [INTERVAL_W-1:0] interval_q;
  logic [  INTERVAL_W:0] soon_from;
  logic [  INTERVAL_W:0] soon_until;
  logic                  tick_soon;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_seen_q  <= 1'b0;
      since_tick_q <= INTERVAL_MAX;
    end else if (!active) begin
      tick_seen_q  <= 1'b0;
      since_tick_q <= INTERVAL_MAX;
    end else if (tick) begin
      tick_seen_q  <= 1'b1;
      since_tick_q <= INTERVAL_W'(1);
    end else if (since_tick_q != INTERVAL_MAX) begin
      since_tick_q <= since_tick_q + INTERVAL_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interval_known_q <= 1'b0;
      interval_q       <= '0;
    end else if (!active) begin
      interval_known_q <= 1'b0;
    end else if (tick) begin
      interval_known_q <= tick_seen_q && (since_tick_q != INTERVAL_MAX);
      interval_q       <= since_tick_q;
    end
  end

  assign soon_from = {1'b0, since_tick_q} + (INTERVAL_W + 1)'(hold_ahead_q);
  assign soon_until = {1'b0, interval_q} + (INTERVAL_W + 1)'(1);
  assign tick_soon  = interval_known_q && (soon_from >= {1'b0, interval_q})
                      && ({1'b0, since_tick_q} <= soon_until);

  // ACT hold ahead of a forced refresh
  // The force stops column commands to its banks in stage 2 two cycles after
  // the tick, and the hold reaches stage 2 two cycles after it is computed.
  // An ACT of stage 2 in cycle a, in any of slots 0 to 2, has its column
  // command from a + ceil(T_RCD/4), so we compute the hold from that many
  // cycles before the predicted tick, plus one for a tick that comes a cycle
  // early. The hold then stays until the forced REF is done. In same-bank mode
  // the REFsb of a forced round follow each other without a tick, so every
  // bank index still to come in the round is held.
  logic                 forced_now;
  logic                 force_coming;
  logic                 hold_wanted;
  logic [NUM_BANKS-1:0] round_banks;
  logic [NUM_BANKS-1:0] refresh_hold_q;

  assign forced_now = active && !phy_ref_failed_i && (debt_q >= debt_limit);
  assign force_coming = active && !phy_ref_failed_i && tick_soon
                        && ((debt_q + DEBT_W'(1)) >= debt_limit);
  assign hold_wanted = forced_now || force_coming;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      round_banks[b] = !same_bank || (BANK_W'(b) >= bank_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refresh_hold_q <= '0;
    end else if (hold_wanted || (refresh_hold_q != '0)) begin
      refresh_hold_q <= hold_wanted ? round_banks : '0;
    end
  end

  logic unused_fields;
  assign unused_fields = ^{phy_ref_act_i.scrub, phy_ref_act_i.replayed, phy_ref_act_i.row,
                           phy_ref_act_i.host, rh_ref_rfm_req_i.all_bank, rh_ref_rfm_req_i.bg,
                           regs_ref_rh_i.limit, regs_ref_rh_i.clear_period, request_d2_q.valid,
                           request_d2_q.force_now, raa_bank[BANK_ID_W-1:BANK_W]};

  logic unused_timing;
  assign unused_timing = ^{regs_ref_timing_i.t_cl, regs_ref_timing_i.t_rp, regs_ref_timing_i.t_ras,
                           regs_ref_timing_i.t_rc, regs_ref_timing_i.t_rrd_s,
                           regs_ref_timing_i.t_rrd_l, regs_ref_timing_i.t_faw,
                           regs_ref_timing_i.t_ccd_s, regs_ref_timing_i.t_wtr_s,
                           regs_ref_timing_i.t_rtp, regs_ref_timing_i.t_wr,
                           regs_ref_timing_i.t_mrd, regs_ref_timing_i.t_mrw,
                           regs_ref_timing_i.t_rfc, regs_ref_timing_i.t_rfcsb,
                           regs_ref_timing_i.t_refsbrd, regs_ref_timing_i.t_refi};

  assign ref_sched_req_o = request_q;
  assign ref_sched_act_block_o = block_q | refresh_hold_q | rfm_hold;
  assign ref_regs_debt_o = debt_q;
  assign ref_regs_lost_o = lost_q;

endmodule
