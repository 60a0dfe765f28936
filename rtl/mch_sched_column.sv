// Column command of the select stage. Every ready row hit that no command in
// flight blocks is a candidate if it fits in the four slots, each queue picks
// its oldest candidate by class, and the higher class of the two winners is
// placed at its earliest slot.
module mch_sched_column
  import mch_pkg::*;
#(
    parameter  int QUEUE_DEPTH = 32,
    localparam int GROUPS      = 1 << BG_W,
    localparam int SLOTS       = SLOTS_PER_CYCLE
) (
    input logic sched_column_run_i,
    input logic sched_column_ret_available_i,

    input mch_sched_cand_t [QUEUE_DEPTH-1:0]                  queue_column_rd_cand_i,
    input mch_sched_cand_t [QUEUE_DEPTH-1:0]                  queue_column_wr_cand_i,
    input mch_sched_cand_t [QUEUE_DEPTH-1:0]                  queue_column_mrd_cand_i,
    input logic            [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] queue_column_rd_older_i,
    input logic            [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] queue_column_wr_older_i,

    input logic [QUEUE_DEPTH-1:0]                rq_column_eligible_i,
    input logic [QUEUE_DEPTH-1:0]                rq_column_ready_i,
    input logic [QUEUE_DEPTH-1:0]                rq_column_hit_i,
    input logic [QUEUE_DEPTH-1:0]                rq_column_aged_i,
    input logic [QUEUE_DEPTH-1:0]                rq_column_new_group_i,
    input logic [QUEUE_DEPTH-1:0][BANK_ID_W-1:0] rq_column_bank_i,
    input logic [QUEUE_DEPTH-1:0][    SLOTS-1:0] rq_column_slots_i,
    input logic [QUEUE_DEPTH-1:0]                wq_column_eligible_i,
    input logic [QUEUE_DEPTH-1:0]                wq_column_ready_i,
    input logic [QUEUE_DEPTH-1:0]                wq_column_hit_i,
    input logic [QUEUE_DEPTH-1:0]                wq_column_aged_i,
    input logic [QUEUE_DEPTH-1:0]                wq_column_new_group_i,
    input logic [QUEUE_DEPTH-1:0]                wq_column_write_i,
    input logic [QUEUE_DEPTH-1:0][BANK_ID_W-1:0] wq_column_bank_i,
    input logic [QUEUE_DEPTH-1:0][    SLOTS-1:0] wq_column_slots_i,

    input logic [QUEUE_DEPTH-1:0]            flight_column_rq_picked_i,
    input logic [QUEUE_DEPTH-1:0]            flight_column_wq_picked_i,
    input logic [QUEUE_DEPTH-1:0]            flight_column_rq_busy_i,
    input logic [QUEUE_DEPTH-1:0]            flight_column_wq_busy_i,
    input logic [QUEUE_DEPTH-1:0]            flight_column_rq_fits_i,
    input logic [QUEUE_DEPTH-1:0]            flight_column_wq_fits_i,
    input logic [     GROUPS-1:0][SLOTS-1:0] flight_column_rd_slots_i,
    input logic [     GROUPS-1:0][SLOTS-1:0] flight_column_wr_slots_i,

    input logic [QUEUE_DEPTH-1:0] rq_column_blocked_i,
    input logic [QUEUE_DEPTH-1:0] rq_column_in_ref_i,
    input logic [QUEUE_DEPTH-1:0] wq_column_blocked_i,
    input logic [QUEUE_DEPTH-1:0] wq_column_in_ref_i,

    output logic                   column_sched_place_o,
    output logic [QUEUE_DEPTH-1:0] column_sched_rq_grant_o,
    output logic [QUEUE_DEPTH-1:0] column_sched_wq_grant_o,
    output logic                   column_sched_from_wq_o,
    output logic [     QIDX_W-1:0] column_sched_index_o,
    output logic [  BANK_ID_W-1:0] column_sched_bank_o,
    output logic                   column_sched_write_o,
    output logic [      SLOTS-1:0] column_sched_start_o,
    output logic [ SLOT_IDX_W-1:0] column_sched_slot_o,
    output logic                   column_sched_in_ref_o,
    output logic [      COL_W-1:0] column_sched_column_o
);

  localparam logic [SLOTS-1:0] TWO_SLOT_STARTS = 4'b0111;
  localparam logic [SLOT_IDX_W-1:0] LAST_TWO_SLOT_START = 2'd2;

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

  function automatic logic [QIDX_W-1:0] index_of(logic [QUEUE_DEPTH-1:0] grant);
    logic [QIDX_W-1:0] index;
    index = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (grant[i]) begin
        index = index | QIDX_W'(i);
      end
    end
    return index;
  endfunction

  // Candidates
  // Slot masks only ever allow a tail of the slots, so a two-slot command
  // fits when slot 2 is allowed. Each entry's earliest slot is found beside
  // the pick, one-hot for the page select and as an index for the command,
  // and only a one-hot select follows it.
  logic [QUEUE_DEPTH-1:0][BANK_ID_W-1:0] rq_bank_s2;
  logic [QUEUE_DEPTH-1:0][BANK_ID_W-1:0] wq_bank_s2;
  logic [QUEUE_DEPTH-1:0] rq_col_candidate;
  logic [QUEUE_DEPTH-1:0] wq_col_candidate;
  slots_t [QUEUE_DEPTH-1:0] rq_col_first;
  slots_t [QUEUE_DEPTH-1:0] wq_col_first;
  logic [QUEUE_DEPTH-1:0][SLOT_IDX_W-1:0] rq_col_slot;
  logic [QUEUE_DEPTH-1:0][SLOT_IDX_W-1:0] wq_col_slot;

  assign rq_bank_s2 = rq_column_bank_i;
  assign wq_bank_s2 = wq_column_bank_i;

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      slots_t rq_slots;
      slots_t wq_slots;
      rq_slots = rq_column_slots_i[i] & TWO_SLOT_STARTS
                 & flight_column_rd_slots_i[rq_bank_s2[i][BANK_ID_W-1-:BG_W]];
      wq_slots = wq_column_slots_i[i] & TWO_SLOT_STARTS
                 & (wq_column_write_i[i] ? flight_column_wr_slots_i[wq_bank_s2[i][BANK_ID_W-1-:BG_W]]
                                         : flight_column_rd_slots_i[wq_bank_s2[i][BANK_ID_W-1-:BG_W]]);
      rq_col_first[i] = rq_slots & ~(rq_slots << 1);
      wq_col_first[i] = wq_slots & ~(wq_slots << 1);
      rq_col_slot[i] = first_slot(rq_slots);
      wq_col_slot[i] = first_slot(wq_slots);
      rq_col_candidate[i] = sched_column_run_i && rq_column_eligible_i[i] && rq_column_ready_i[i]
          && rq_column_hit_i[i] && !flight_column_rq_picked_i[i] && !flight_column_rq_busy_i[i]
          && !rq_column_blocked_i[i] && sched_column_ret_available_i
          && rq_column_slots_i[i][LAST_TWO_SLOT_START] && flight_column_rq_fits_i[i];
      wq_col_candidate[i] = sched_column_run_i && wq_column_eligible_i[i] && wq_column_ready_i[i]
          && wq_column_hit_i[i] && !flight_column_wq_picked_i[i] && !flight_column_wq_busy_i[i]
          && !wq_column_blocked_i[i]
          && (wq_column_write_i[i] || sched_column_ret_available_i)
          && wq_column_slots_i[i][LAST_TWO_SLOT_START] && flight_column_wq_fits_i[i];
    end
  end

  // Picks
  logic [QUEUE_DEPTH-1:0] rq_col_grant;
  logic                   rq_col_valid;
  logic [            1:0] rq_col_class;
  logic [QUEUE_DEPTH-1:0] wq_col_grant;
  logic                   wq_col_valid;
  logic [            1:0] wq_col_class;

  mch_sched_pick #(
      .N(QUEUE_DEPTH)
  ) u_rq_pick (
      .candidate_i  (rq_col_candidate),
      .aged_i       (rq_column_aged_i),
      .preferred_i  (rq_column_new_group_i),
      .older_i      (queue_column_rd_older_i),
      .grant_o      (rq_col_grant),
      .grant_valid_o(rq_col_valid),
      .grant_class_o(rq_col_class)
  );

  mch_sched_pick #(
      .N(QUEUE_DEPTH)
  ) u_wq_pick (
      .candidate_i  (wq_col_candidate),
      .aged_i       (wq_column_aged_i),
      .preferred_i  (wq_column_new_group_i),
      .older_i      (queue_column_wr_older_i),
      .grant_o      (wq_col_grant),
      .grant_valid_o(wq_col_valid),
      .grant_class_o(wq_col_class)
  );

  // Winner
  // Read mode can offer both a host read and a merge read. The higher class
  // wins and a tie goes to the host read.
  logic col_from_wq;

  assign col_from_wq = wq_col_valid && (!rq_col_valid || (wq_col_class > rq_col_class));

  // Each queue's winner is read out with its own grant, the queue is chosen last
  logic   [ BANK_ID_W-1:0] rq_col_bank;
  logic   [ BANK_ID_W-1:0] wq_col_bank;
  slots_t                  rq_col_start;
  slots_t                  wq_col_start;
  logic   [SLOT_IDX_W-1:0] rq_col_start_slot;
  logic   [SLOT_IDX_W-1:0] wq_col_start_slot;
  logic                    wq_col_write;
  logic                    rq_col_in_ref;
  logic                    wq_col_in_ref;
  logic   [     COL_W-1:0] rq_col_column;
  logic   [     COL_W-1:0] wq_col_column;

  always_comb begin
    rq_col_bank = '0;
    wq_col_bank = '0;
    rq_col_start = '0;
    wq_col_start = '0;
    rq_col_start_slot = '0;
    wq_col_start_slot = '0;
    wq_col_write = 1'b0;
    rq_col_in_ref = 1'b0;
    wq_col_in_ref = 1'b0;
    rq_col_column = '0;
    wq_col_column = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      rq_col_bank |= {BANK_ID_W{rq_col_grant[i]}} & rq_bank_s2[i];
      wq_col_bank |= {BANK_ID_W{wq_col_grant[i]}} & wq_bank_s2[i];
      rq_col_start |= {SLOTS{rq_col_grant[i]}} & rq_col_first[i];
      wq_col_start |= {SLOTS{wq_col_grant[i]}} & wq_col_first[i];
      rq_col_start_slot |= {SLOT_IDX_W{rq_col_grant[i]}} & rq_col_slot[i];
      wq_col_start_slot |= {SLOT_IDX_W{wq_col_grant[i]}} & wq_col_slot[i];
      rq_col_in_ref |= rq_col_grant[i] && rq_column_in_ref_i[i];
      wq_col_in_ref |= wq_col_grant[i] && wq_column_in_ref_i[i];
      wq_col_write |= wq_col_grant[i] && wq_column_write_i[i];
      // Address fields of a ready entry hold until its issue, so the live
      // candidate is read here instead of a registered copy.
      rq_col_column |= {COL_W{rq_col_grant[i]}} & queue_column_rd_cand_i[i].dram.col;
      wq_col_column |= {COL_W{wq_col_grant[i]}} & (wq_column_write_i[i] ?
          queue_column_wr_cand_i[i].dram.col : queue_column_mrd_cand_i[i].dram.col);
    end
  end

  assign column_sched_place_o   = rq_col_valid || wq_col_valid;
  assign column_sched_rq_grant_o = col_from_wq ? '0 : rq_col_grant;
  assign column_sched_wq_grant_o = col_from_wq ? wq_col_grant : '0;
  assign column_sched_from_wq_o = col_from_wq;
  assign column_sched_index_o   = col_from_wq ? index_of(wq_col_grant) : index_of(rq_col_grant);
  assign column_sched_bank_o    = col_from_wq ? wq_col_bank : rq_col_bank;
  assign column_sched_write_o   = col_from_wq && wq_col_write;
  assign column_sched_start_o   = col_from_wq ? wq_col_start : rq_col_start;
  assign column_sched_slot_o    = col_from_wq ? wq_col_start_slot : rq_col_start_slot;
  assign column_sched_in_ref_o  = col_from_wq ? wq_col_in_ref : rq_col_in_ref;
  assign column_sched_column_o  = col_from_wq ? wq_col_column : rq_col_column;

endmodule
