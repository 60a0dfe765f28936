// Non-column commands of the select stage. A refresh request goes first, else
// each queue picks its oldest ready ACT or PRE by class and the higher class
// of the two winners is placed (an aged WR at the head wins a tie), at the
// earliest slot that its timing allows and the column command of the cycle
// leaves free. In a cycle without a column command or refresh, the oldest
// candidate of the other kind goes beside it, so an ACT and a PRE can share a
// cycle.
module mch_sched_page
  import mch_pkg::*;
#(
    parameter  int QUEUE_DEPTH = 32,
    localparam int GROUPS      = 1 << BG_W,
    localparam int SLOTS       = SLOTS_PER_CYCLE
) (
    input logic sched_page_run_i,

    input mch_sched_cand_t [QUEUE_DEPTH-1:0]                  queue_page_rd_cand_i,
    input mch_sched_cand_t [QUEUE_DEPTH-1:0]                  queue_page_wr_cand_i,
    input mch_sched_cand_t [QUEUE_DEPTH-1:0]                  queue_page_mrd_cand_i,
    input logic            [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] queue_page_rd_older_i,
    input logic            [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] queue_page_wr_older_i,

    input logic [QUEUE_DEPTH-1:0]                rq_page_eligible_i,
    input logic [QUEUE_DEPTH-1:0]                rq_page_ready_i,
    input logic [QUEUE_DEPTH-1:0]                rq_page_open_i,
    input logic [QUEUE_DEPTH-1:0]                rq_page_hit_i,
    input logic [QUEUE_DEPTH-1:0]                rq_page_aged_i,
    input logic [QUEUE_DEPTH-1:0]                rq_page_miss_aged_i,
    input logic [QUEUE_DEPTH-1:0]                rq_page_closed_aged_i,
    input logic [QUEUE_DEPTH-1:0]                rq_page_conflict_aged_i,
    input logic [QUEUE_DEPTH-1:0]                rq_page_head_i,
    input logic [QUEUE_DEPTH-1:0][BANK_ID_W-1:0] rq_page_bank_i,
    input logic [QUEUE_DEPTH-1:0][    SLOTS-1:0] rq_page_act_slots_i,
    input logic [QUEUE_DEPTH-1:0][    SLOTS-1:0] rq_page_pre_slots_i,
    input logic [QUEUE_DEPTH-1:0]                rq_page_held_i,
    input logic [QUEUE_DEPTH-1:0]                rq_page_in_ref_i,
    input logic [QUEUE_DEPTH-1:0]                wq_page_eligible_i,
    input logic [QUEUE_DEPTH-1:0]                wq_page_ready_i,
    input logic [QUEUE_DEPTH-1:0]                wq_page_open_i,
    input logic [QUEUE_DEPTH-1:0]                wq_page_hit_i,
    input logic [QUEUE_DEPTH-1:0]                wq_page_aged_i,
    input logic [QUEUE_DEPTH-1:0]                wq_page_miss_aged_i,
    input logic [QUEUE_DEPTH-1:0]                wq_page_closed_aged_i,
    input logic [QUEUE_DEPTH-1:0]                wq_page_conflict_aged_i,
    input logic [QUEUE_DEPTH-1:0]                wq_page_head_i,
    input logic [QUEUE_DEPTH-1:0]                wq_page_write_i,
    input logic [QUEUE_DEPTH-1:0][BANK_ID_W-1:0] wq_page_bank_i,
    input logic [QUEUE_DEPTH-1:0][    SLOTS-1:0] wq_page_act_slots_i,
    input logic [QUEUE_DEPTH-1:0][    SLOTS-1:0] wq_page_pre_slots_i,
    input logic [QUEUE_DEPTH-1:0]                wq_page_held_i,
    input logic [QUEUE_DEPTH-1:0]                wq_page_in_ref_i,

    input logic [  NUM_BANKS-1:0]            flight_page_busy_any_i,
    input logic                              flight_page_refresh_i,
    input logic [QUEUE_DEPTH-1:0]            flight_page_rq_picked_i,
    input logic [QUEUE_DEPTH-1:0]            flight_page_wq_picked_i,
    input logic [QUEUE_DEPTH-1:0]            flight_page_rq_busy_i,
    input logic [QUEUE_DEPTH-1:0]            flight_page_wq_busy_i,
    input logic [QUEUE_DEPTH-1:0]            flight_page_rq_act_fits_i,
    input logic [QUEUE_DEPTH-1:0]            flight_page_wq_act_fits_i,
    input logic [     GROUPS-1:0][SLOTS-1:0] flight_page_act_slots_i,
    input logic [      SLOTS-1:0]            flight_page_faw_slots_i,

    input logic [QUEUE_DEPTH-1:0] rq_page_hits_waiting_i,
    input logic [QUEUE_DEPTH-1:0] rq_page_aged_hits_waiting_i,
    input logic [QUEUE_DEPTH-1:0] wq_page_hits_waiting_i,
    input logic [QUEUE_DEPTH-1:0] wq_page_aged_hits_waiting_i,
    input logic                   sched_page_head_write_i,
    input logic [  NUM_BANKS-1:0] sched_page_ref_banks_i,

    input mch_ref_req_t             sched_page_ref_i,
    input logic                     sched_page_ref_close_i,
    input logic         [SLOTS-1:0] sched_page_ref_slots_i,

    input logic             column_page_place_i,
    input logic [SLOTS-1:0] column_page_start_i,
    input logic             column_page_in_ref_i,

    output mch_sched_cmd_t page_sched_cmd_o,
    output logic           page_sched_refresh_o,
    output logic           page_sched_act_o,
    output logic           page_sched_act_scrub_o,
    output logic           page_sched_main_write_o,
    output logic           page_sched_pair_write_o,
    output logic           page_sched_pair_act_o,
    output mch_sched_cmd_t page_sched_pre_o,
    output logic           page_sched_pre_ready_o
);

  // The write queue keeps its last entry for the scrubber
  localparam int SCRUB_ENTRY = QUEUE_DEPTH - 1;
  localparam logic [SLOTS-1:0] TWO_SLOT_STARTS = 4'b0111;
  localparam logic [SLOT_IDX_W-1:0] LAST_TWO_SLOT_START = 2'd2;
  localparam logic [SLOT_IDX_W-1:0] LAST_SLOT = 2'd3;

  typedef logic [SLOTS-1:0] slots_t;

  function automatic logic [SLOT_IDX_W-1:0] first_slot(slots_t slots);
    logic [SLOT_IDX_W-1:0] slot;
    slot = '0;
    for (int x = SLOTS - 1; x >= 0; x--) begin
      if (slots[x]) begin
        slot = SLOT_IDX_W'(x);
      end
    end
    return slot;
  endfunction

  // Slots left to the command for each place of the column command: none,
  // or starting at slot 0, 1 or 2
  typedef slots_t [SLOTS-1:0] fit_t;

  function automatic fit_t fit_around(slots_t slots, logic two_slot);
    fit_t fit;
    fit[0] = slots;
    for (int c = 0; c < SLOTS - 1; c++) begin
      slots_t taken;
      taken = slots_t'(3) << c;
      fit[c+1] = slots & ~taken & (two_slot ? ~(taken >> 1) : '1);
    end
    return fit;
  endfunction

  // Candidates
  // A row conflict is closed only once no hit to its bank is waiting, or no
  // aged hit if the conflicting entry is aged, or at once for the head. An
  // entry held for row hammer gets no PRE either, since its ACT could not
  // follow.
  logic [QUEUE_DEPTH-1:0] rq_candidate;
  logic [QUEUE_DEPTH-1:0] wq_candidate;
  fit_t [QUEUE_DEPTH-1:0] rq_fit;
  fit_t [QUEUE_DEPTH-1:0] wq_fit;
  logic                   act_allowed;

  assign act_allowed = !flight_page_refresh_i && flight_page_faw_slots_i[LAST_TWO_SLOT_START];

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      logic [BG_W-1:0] rq_group;
      logic [BG_W-1:0] wq_group;
      logic rq_act;
      logic rq_pre;
      logic wq_act;
      logic wq_pre;
      rq_group = rq_page_bank_i[i][BANK_ID_W-1-:BG_W];
      wq_group = wq_page_bank_i[i][BANK_ID_W-1-:BG_W];

      rq_act = !rq_page_open_i[i] && act_allowed && rq_page_act_slots_i[i][LAST_TWO_SLOT_START]
               && flight_page_rq_act_fits_i[i];
      rq_pre = rq_page_open_i[i] && !rq_page_hit_i[i] && rq_page_pre_slots_i[i][LAST_SLOT]
               && (!rq_page_hits_waiting_i[i]
                   || (rq_page_aged_i[i] && !rq_page_aged_hits_waiting_i[i])
                   || rq_page_head_i[i]);
      rq_candidate[i] = sched_page_run_i && rq_page_eligible_i[i] && rq_page_ready_i[i]
                        && !flight_page_rq_picked_i[i] && !flight_page_rq_busy_i[i]
                        && !rq_page_held_i[i] && !rq_page_in_ref_i[i]
                        && (rq_act || rq_pre);
      rq_fit[i] = fit_around(
        rq_page_open_i[i] ? rq_page_pre_slots_i[i] : rq_page_act_slots_i[i]
          & flight_page_act_slots_i[rq_group] & flight_page_faw_slots_i
          & TWO_SLOT_STARTS,
        !rq_page_open_i[i]
      );

      wq_act = !wq_page_open_i[i] && act_allowed && wq_page_act_slots_i[i][LAST_TWO_SLOT_START]
               && flight_page_wq_act_fits_i[i];
      wq_pre = wq_page_open_i[i] && !wq_page_hit_i[i] && wq_page_pre_slots_i[i][LAST_SLOT]
               && (!wq_page_hits_waiting_i[i]
                   || (wq_page_aged_i[i] && !wq_page_aged_hits_waiting_i[i])
                   || wq_page_head_i[i]);
      wq_candidate[i] = sched_page_run_i && wq_page_eligible_i[i] && wq_page_ready_i[i]
                        && !flight_page_wq_picked_i[i] && !flight_page_wq_busy_i[i]
                        && !wq_page_held_i[i] && !wq_page_in_ref_i[i]
                        && (wq_act || wq_pre);
      wq_fit[i] = fit_around(
        wq_page_open_i[i] ? wq_page_pre_slots_i[i] : wq_page_act_slots_i[i]
          & flight_page_act_slots_i[wq_group] & flight_page_faw_slots_i
          & TWO_SLOT_STARTS,
        !wq_page_open_i[i]
      );
    end
  end

  // Picks
  // An ACT goes before a PRE of the same class. When nearly every access
  // misses, the ACT rate bounds the bandwidth, and PREs fit into the cycles
  // that tRRD leaves free. Every pick has its own copy of the aged flags,
  // masked to the entries it can take (a row miss, a closed bank or a row
  // conflict), which spreads the load of the age orders over several
  // registers.
  logic [QUEUE_DEPTH-1:0] rq_grant;
  logic                   rq_valid;
  logic [            1:0] rq_class;
  logic [QUEUE_DEPTH-1:0] wq_grant;
  logic                   wq_valid;
  logic [            1:0] wq_class;

  mch_sched_pick #(
      .N(QUEUE_DEPTH)
  ) u_rq_pick (
      .candidate_i  (rq_candidate),
      .aged_i       (rq_page_miss_aged_i),
      .preferred_i  (~rq_page_open_i),
      .older_i      (queue_page_rd_older_i),
      .grant_o      (rq_grant),
      .grant_valid_o(rq_valid),
      .grant_class_o(rq_class)
  );

  mch_sched_pick #(
      .N(QUEUE_DEPTH)
  ) u_wq_pick (
      .candidate_i  (wq_candidate),
      .aged_i       (wq_page_miss_aged_i),
      .preferred_i  (~wq_page_open_i),
      .older_i      (queue_page_wr_older_i),
      .grant_o      (wq_grant),
      .grant_valid_o(wq_valid),
      .grant_class_o(wq_class)
  );

  // Picks of each kind
  // The main winner is always one of these two, because the classes match.
  // The other one becomes the second command of the cycle.
  logic [QUEUE_DEPTH-1:0] rq_act_grant;
  logic                   rq_act_valid;
  logic [            1:0] rq_act_class;
  logic [QUEUE_DEPTH-1:0] wq_act_grant;
  logic                   wq_act_valid;
  logic [            1:0] wq_act_class;
  logic [QUEUE_DEPTH-1:0] rq_pre_grant;
  logic                   rq_pre_valid;
  logic [            1:0] rq_pre_class;
  logic [QUEUE_DEPTH-1:0] wq_pre_grant;
  logic                   wq_pre_valid;
  logic [            1:0] wq_pre_class;

  mch_sched_pick #(
      .N(QUEUE_DEPTH)
  ) u_rq_act_pick (
      .candidate_i  (rq_candidate & ~rq_page_open_i),
      .aged_i       (rq_page_closed_aged_i),
      .preferred_i  ('1),
      .older_i      (queue_page_rd_older_i),
      .grant_o      (rq_act_grant),
      .grant_valid_o(rq_act_valid),
      .grant_class_o(rq_act_class)
  );

  mch_sched_pick #(
      .N(QUEUE_DEPTH)
  ) u_wq_act_pick (
      .candidate_i  (wq_candidate & ~wq_page_open_i),
      .aged_i       (wq_page_closed_aged_i),
      .preferred_i  ('1),
      .older_i      (queue_page_wr_older_i),
      .grant_o      (wq_act_grant),
      .grant_valid_o(wq_act_valid),
      .grant_class_o(wq_act_class)
  );

  mch_sched_pick #(
      .N(QUEUE_DEPTH)
  ) u_rq_pre_pick (
      .candidate_i  (rq_candidate & rq_page_open_i),
      .aged_i       (rq_page_conflict_aged_i),
      .preferred_i  ('0),
      .older_i      (queue_page_rd_older_i),
      .grant_o      (rq_pre_grant),
      .grant_valid_o(rq_pre_valid),
      .grant_class_o(rq_pre_class)
  );

  mch_sched_pick #(
      .N(QUEUE_DEPTH)
  ) u_wq_pre_pick (
      .candidate_i  (wq_candidate & wq_page_open_i),
      .aged_i       (wq_page_conflict_aged_i),
      .preferred_i  ('0),
      .older_i      (queue_page_wr_older_i),
      .grant_o      (wq_pre_grant),
      .grant_valid_o(wq_pre_valid),
      .grant_class_o(wq_pre_class)
  );

  // Winner
  logic                 from_wq;
  logic                 page_place;
  logic [BANK_ID_W-1:0] page_bank;
  logic                 page_open;
  fit_t                 page_fit;
  logic [    ROW_W-1:0] page_row;
  logic [   HOST_W-1:0] page_host;

  // An aged WR at the head goes before the aged reads that are younger than
  // it. Ties of class otherwise go to the read queue.
  logic head_write_candidate;
  logic head_write_act;
  logic head_write_pre;

  assign head_write_candidate = sched_page_head_write_i && (|(wq_candidate & wq_page_head_i));
  assign head_write_act = sched_page_head_write_i && (|(wq_candidate & wq_page_head_i & ~wq_page_open_i));
  assign head_write_pre = sched_page_head_write_i && (|(wq_candidate & wq_page_head_i & wq_page_open_i));

  assign from_wq    = wq_valid && (!rq_valid || (wq_class > rq_class) || head_write_candidate);
  assign page_place = rq_valid || wq_valid;

  logic [BANK_ID_W-1:0] rq_bank;
  logic [BANK_ID_W-1:0] wq_bank;
  logic                 rq_open;
  logic                 wq_open;
  fit_t                 rq_fit_won;
  fit_t                 wq_fit_won;
  logic [    ROW_W-1:0] rq_row;
  logic [    ROW_W-1:0] wq_row;
  logic [   HOST_W-1:0] rq_host;
  logic [   HOST_W-1:0] wq_host;

  always_comb begin
    rq_host = '0;
    wq_host = '0;
    rq_bank = '0;
    wq_bank = '0;
    rq_open = 1'b0;
    wq_open = 1'b0;
    rq_fit_won = '0;
    wq_fit_won = '0;
    rq_row = '0;
    wq_row = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      rq_bank |= {BANK_ID_W{rq_grant[i]}} & rq_page_bank_i[i];
      wq_bank |= {BANK_ID_W{wq_grant[i]}} & wq_page_bank_i[i];
      rq_open |= rq_grant[i] && rq_page_open_i[i];
      wq_open |= wq_grant[i] && wq_page_open_i[i];
      rq_fit_won |= {SLOTS * SLOTS{rq_grant[i]}} & rq_fit[i];
      wq_fit_won |= {SLOTS * SLOTS{wq_grant[i]}} & wq_fit[i];
      rq_row |= {ROW_W{rq_grant[i]}} & queue_page_rd_cand_i[i].dram.row;
      wq_row |= {ROW_W{wq_grant[i]}} & (wq_page_write_i[i] ?
          queue_page_wr_cand_i[i].dram.row : queue_page_mrd_cand_i[i].dram.row);
      rq_host |= {HOST_W{rq_grant[i]}} & queue_page_rd_cand_i[i].host;
      wq_host |= {HOST_W{wq_grant[i]}} & (wq_page_write_i[i] ?
          queue_page_wr_cand_i[i].host : queue_page_mrd_cand_i[i].host);
    end
  end

  assign page_bank = from_wq ? wq_bank : rq_bank;
  assign page_open = from_wq ? wq_open : rq_open;
  assign page_fit  = from_wq ? wq_fit_won : rq_fit_won;
  assign page_row  = from_wq ? wq_row : rq_row;
  assign page_host = from_wq ? wq_host : rq_host;

  // Winner of each kind, with its slots in a cycle without a column command
  logic                   act_from_wq;
  logic                   pre_from_wq;
  logic                   act_valid;
  logic                   pre_valid;
  logic   [BANK_ID_W-1:0] rq_act_bank;
  logic   [BANK_ID_W-1:0] wq_act_bank;
  logic   [BANK_ID_W-1:0] rq_pre_bank;
  logic   [BANK_ID_W-1:0] wq_pre_bank;
  slots_t                 rq_act_slots;
  slots_t                 wq_act_slots;
  slots_t                 rq_pre_slots;
  slots_t                 wq_pre_slots;
  logic   [    ROW_W-1:0] rq_act_row;
  logic   [    ROW_W-1:0] wq_act_row;
  logic   [BANK_ID_W-1:0] act_bank;
  logic   [BANK_ID_W-1:0] pre_bank;
  slots_t                 act_slots;
  slots_t                 pre_slots;
  logic   [    ROW_W-1:0] act_row;
  logic   [   HOST_W-1:0] rq_act_host;
  logic   [   HOST_W-1:0] wq_act_host;
  logic   [   HOST_W-1:0] act_host;

  assign act_from_wq = wq_act_valid && (!rq_act_valid || (wq_act_class > rq_act_class)
                                        || head_write_act);
  assign pre_from_wq = wq_pre_valid && (!rq_pre_valid || (wq_pre_class > rq_pre_class)
                                        || head_write_pre);
  assign act_valid   = rq_act_valid || wq_act_valid;
  assign pre_valid   = rq_pre_valid || wq_pre_valid;

  always_comb begin
    rq_act_bank  = '0;
    wq_act_bank  = '0;
    rq_pre_bank  = '0;
    wq_pre_bank  = '0;
    rq_act_slots = '0;
    wq_act_slots = '0;
    rq_pre_slots = '0;
    wq_pre_slots = '0;
    rq_act_row   = '0;
    wq_act_row   = '0;
    rq_act_host  = '0;
    wq_act_host  = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      rq_act_bank |= {BANK_ID_W{rq_act_grant[i]}} & rq_page_bank_i[i];
      wq_act_bank |= {BANK_ID_W{wq_act_grant[i]}} & wq_page_bank_i[i];
      rq_pre_bank |= {BANK_ID_W{rq_pre_grant[i]}} & rq_page_bank_i[i];
      wq_pre_bank |= {BANK_ID_W{wq_pre_grant[i]}} & wq_page_bank_i[i];
      rq_act_slots |= {SLOTS{rq_act_grant[i]}} & rq_fit[i][0];
      wq_act_slots |= {SLOTS{wq_act_grant[i]}} & wq_fit[i][0];
      rq_pre_slots |= {SLOTS{rq_pre_grant[i]}} & rq_fit[i][0];
      wq_pre_slots |= {SLOTS{wq_pre_grant[i]}} & wq_fit[i][0];
      rq_act_row |= {ROW_W{rq_act_grant[i]}} & queue_page_rd_cand_i[i].dram.row;
      wq_act_row |= {ROW_W{wq_act_grant[i]}} & (wq_page_write_i[i] ?
          queue_page_wr_cand_i[i].dram.row : queue_page_mrd_cand_i[i].dram.row);
      rq_act_host |= {HOST_W{rq_act_grant[i]}} & queue_page_rd_cand_i[i].host;
      wq_act_host |= {HOST_W{wq_act_grant[i]}} & (wq_page_write_i[i] ?
          queue_page_wr_cand_i[i].host : queue_page_mrd_cand_i[i].host);
    end
  end

  assign act_bank  = act_from_wq ? wq_act_bank : rq_act_bank;
  assign pre_bank  = pre_from_wq ? wq_pre_bank : rq_pre_bank;
  assign act_slots = act_from_wq ? wq_act_slots : rq_act_slots;
  assign pre_slots = pre_from_wq ? wq_pre_slots : rq_pre_slots;
  assign act_row   = act_from_wq ? wq_act_row : rq_act_row;
  assign act_host  = act_from_wq ? wq_act_host : rq_act_host;

  // Refresh
  // A forced refresh acts on the column side alone
  logic     ref_place;
  mch_cmd_e ref_cmd;
  logic     unused_force;

  assign unused_force = sched_page_ref_i.force_now;

  assign ref_place = sched_page_run_i && sched_page_ref_i.valid && !flight_page_refresh_i
                     && !(|(sched_page_ref_banks_i & flight_page_busy_any_i))
                     && (|sched_page_ref_slots_i);

  always_comb begin
    if (sched_page_ref_close_i) begin
      ref_cmd = sched_page_ref_i.all_bank ? CMD_PREAB : CMD_PRESB;
    end else if (sched_page_ref_i.rfm) begin
      ref_cmd = sched_page_ref_i.all_bank ? CMD_RFMAB : CMD_RFMSB;
    end else begin
      ref_cmd = sched_page_ref_i.all_bank ? CMD_REFAB : CMD_REFSB;
    end
  end

  // Placement
  // Only a PREAB or PRESB can meet the column command's bank, and is then
  // dropped: an ACT needs a closed bank, and a row conflict is closed only when
  // no hit to its bank waits or the bank is held for an aged conflict.
  // Each place of the column command gets its slot found first, and the
  // column's start, which comes late, only selects among them.
  logic                                  other_place;
  fit_t                                  other_fits;
  logic [     SLOTS-1:0]                 other_fit_any;
  logic [     SLOTS-1:0][SLOT_IDX_W-1:0] other_fit_slot;
  logic [SLOT_IDX_W-1:0]                 other_slot;

  assign other_place = ref_place || page_place;
  assign other_fits  = ref_place ? fit_around(sched_page_ref_slots_i, 1'b0) : page_fit;

  for (genvar c = 0; c < SLOTS; c++) begin : g_place
    assign other_fit_any[c]  = |other_fits[c];
    assign other_fit_slot[c] = first_slot(other_fits[c]);
  end

  always_comb begin
    other_slot = '0;
    for (int c = 0; c < SLOTS - 1; c++) begin
      other_slot |= column_page_start_i[c] ? other_fit_slot[c+1] : '0;
    end
  end

  mch_sched_cmd_t main_cmd;

  always_comb begin
    main_cmd         = '0;
    main_cmd.src     = SRC_NONE;
    main_cmd.cmd.cmd = CMD_NOP;
    if (ref_place) begin
      main_cmd.cmd.cmd  = ref_cmd;
      main_cmd.cmd.bank = sched_page_ref_i.all_bank ? '0 : sched_page_ref_i.bank;
    end else if (page_place) begin
      main_cmd.cmd.cmd  = page_open ? CMD_PRE : CMD_ACT;
      main_cmd.cmd.bg   = page_bank[BANK_ID_W-1-:BG_W];
      main_cmd.cmd.bank = page_bank[BANK_W-1:0];
      main_cmd.cmd.row  = page_open ? '0 : page_row;
      main_cmd.host     = page_open ? '0 : page_host;
    end
  end

  // Second command
  // The main command keeps its slot and the other kind takes the earliest
  // slot left. Both slot sets are tails, and no column command is placed, so
  // the main command always has a slot here. An ACT starting one slot before
  // the PRE would cover it.
  logic   pair_allowed;
  slots_t act_first;
  slots_t pre_first;
  slots_t act_beside_pre;
  slots_t pre_beside_act;
  slots_t act_final;
  slots_t pre_final;

  assign pair_allowed = !column_page_place_i && !ref_place && act_valid && pre_valid;
  assign act_first = act_slots & ~(act_slots << 1);
  assign pre_first = pre_slots & ~(pre_slots << 1);
  assign act_beside_pre = act_slots & ~(pre_first | (pre_first >> 1));
  assign pre_beside_act = pre_slots & ~(act_first | (act_first << 1));
  assign act_final = page_open ? act_beside_pre : act_slots;
  assign pre_final = page_open ? pre_slots : pre_beside_act;

  // Valid bit, slot and lane 1 payload are worked out for either outcome of
  // the column select and picked by it last, because the column command is
  // the latest input here
  logic pair_without_column;
  logic valid_with_column;
  logic valid_without_column;
  logic act_with_column;
  logic act_without_column;
  logic main_valid;

  assign pair_without_column = !ref_place && act_valid && pre_valid;
  assign valid_with_column = other_place
                             && (|(column_page_start_i[SLOTS-2:0] & other_fit_any[SLOTS-1:1]))
                             && !(ref_place && sched_page_ref_close_i && column_page_in_ref_i);
  assign valid_without_column = (pair_without_column && page_open) ? (|act_final)
                                                                     : (other_place && other_fit_any[0]);
  assign act_with_column = valid_with_column && !ref_place && page_place && !page_open;
  assign act_without_column = valid_without_column && !ref_place && page_place
                              && (!page_open || pair_without_column);
  assign main_valid = column_page_place_i ? valid_with_column : valid_without_column;

  // The ACT of a pair always takes the other command's lane, the PRE the
  // column command's, so every ACT is seen in one lane downstream. A PRE
  // picked first moves to the column lane even if the ACT then finds no slot,
  // which keeps the slot checks off the lane select of the payload.
  mch_sched_cmd_t cmd_with_column;
  mch_sched_cmd_t cmd_without_column;

  always_comb begin
    cmd_with_column = main_cmd;
    cmd_with_column.slot = other_slot;
    cmd_without_column = main_cmd;
    cmd_without_column.slot = other_fit_slot[0];
    if (pair_without_column && page_open) begin
      cmd_without_column.slot     = first_slot(act_final);
      cmd_without_column.cmd.cmd  = CMD_ACT;
      cmd_without_column.cmd.bg   = act_bank[BANK_ID_W-1-:BG_W];
      cmd_without_column.cmd.bank = act_bank[BANK_W-1:0];
      cmd_without_column.cmd.row  = act_row;
      cmd_without_column.host     = act_host;
    end
    page_sched_cmd_o = column_page_place_i ? cmd_with_column : cmd_without_column;
    page_sched_cmd_o.valid = main_valid;
  end

  // For stage 3, whether the main command is a valid ACT, and the PRE of a
  // pair as it would be without a column command, which keeps the column
  // select off the lane's valid bit
  logic pre_ready;

  assign pre_ready = !ref_place && act_valid && pre_valid && (|pre_final);
  assign page_sched_refresh_o = ref_place;
  assign page_sched_act_o = column_page_place_i ? act_with_column : act_without_column;
  assign page_sched_pre_ready_o = pre_ready;

  // Scrub mark of the lane 1 ACT, meaningful only with a valid ACT
  logic page_scrub;
  logic act_scrub;

  assign page_scrub = from_wq && wq_grant[SCRUB_ENTRY];
  assign act_scrub = act_from_wq && wq_act_grant[SCRUB_ENTRY];
  assign page_sched_act_scrub_o = (!column_page_place_i && pair_without_column && page_open)
                                  ? act_scrub : page_scrub;

  // Whether the lane 1 ACT opens a row for a WR, for the main pick and for
  // the ACT of a pair. Every other ACT is for a RD or a merge read. The
  // column select between them is left to the scheduler.
  assign page_sched_main_write_o = from_wq && (|(wq_grant & wq_page_write_i));
  assign page_sched_pair_write_o = act_from_wq && (|(wq_act_grant & wq_page_write_i));
  assign page_sched_pair_act_o   = pair_without_column && page_open;

  always_comb begin
    page_sched_pre_o          = '0;
    page_sched_pre_o.valid    = !column_page_place_i && pre_ready;
    page_sched_pre_o.slot     = first_slot(pre_final);
    page_sched_pre_o.cmd.cmd  = pair_allowed ? CMD_PRE : CMD_NOP;
    page_sched_pre_o.cmd.bg   = pre_bank[BANK_ID_W-1-:BG_W];
    page_sched_pre_o.cmd.bank = pre_bank[BANK_W-1:0];
    page_sched_pre_o.src      = SRC_NONE;
  end

endmodule
