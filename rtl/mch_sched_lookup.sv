// First scheduler stage for one queue. Each candidate looks up its bank in the
// tracker, and we register whether it is a row hit, a row conflict or a closed
// bank, with the slots at which its next command may start as far as the
// tracker knows. Per bank we also register which banks have hits, aged hits
// and aged conflicts waiting among the entries that the next cycle's mode
// serves, the bank of a WR at the head that is a row hit, and the bank of the
// head (the entry that aged first) if the head is here and a row conflict,
// for the page policy of the next stage. Each bank is
// also registered one-hot, as a bank group and a bank within it, so that the
// next stage reads per-bank flags without decoding the bank. The aged flags
// of the page picks are registered once for each pick, masked to row misses,
// closed banks and row conflicts. For the mode we also register whether the
// head's column may go, whether a WR at the head waits for T_RCD, and whether
// any RD or WR can place its next command.
module mch_sched_lookup
  import mch_pkg::*;
#(
    parameter  int QUEUE_DEPTH     = 32,
    localparam int GROUPS          = 1 << BG_W,
    localparam int BANKS_PER_GROUP = 1 << BANK_W,
    localparam int SLOTS           = SLOTS_PER_CYCLE
) (
    input logic clk,
    input logic rst_n,
    input logic sched_lookup_enable_i,

    input logic           [QUEUE_DEPTH-1:0]                queue_lookup_ready_i,
    input logic           [QUEUE_DEPTH-1:0]                queue_lookup_write_i,
    input logic           [QUEUE_DEPTH-1:0]                queue_lookup_aged_i,
    input logic           [QUEUE_DEPTH-1:0]                sched_lookup_pick_aged_i,
    input logic           [QUEUE_DEPTH-1:0]                sched_lookup_eligible_i,
    input logic           [QUEUE_DEPTH-1:0]                sched_lookup_head_i,
    input mch_dram_addr_t [QUEUE_DEPTH-1:0]                queue_lookup_dram_i,
    input logic           [QUEUE_DEPTH-1:0][NUM_BANKS-1:0] queue_lookup_bank_sel_i,
    input logic           [       BG_W-1:0]                sched_lookup_last_group_i,
    input logic           [QUEUE_DEPTH-1:0]                sched_lookup_act_held_i,
    input logic           [QUEUE_DEPTH-1:0]                sched_lookup_col_held_i,

    input logic [NUM_BANKS-1:0]            track_lookup_open_i,
    input logic [NUM_BANKS-1:0][ROW_W-1:0] track_lookup_row_i,
    input logic [NUM_BANKS-1:0][SLOTS-1:0] track_lookup_act_slots_i,
    input logic [NUM_BANKS-1:0][SLOTS-1:0] track_lookup_pre_slots_i,
    input logic [NUM_BANKS-1:0][SLOTS-1:0] track_lookup_col_slots_i,
    input logic [   GROUPS-1:0][SLOTS-1:0] track_lookup_rd_slots_i,
    input logic [   GROUPS-1:0][SLOTS-1:0] track_lookup_wr_slots_i,
    input logic [   GROUPS-1:0][SLOTS-1:0] track_lookup_act_group_slots_i,
    input logic [    SLOTS-1:0]            track_lookup_any_slots_i,

    output logic [QUEUE_DEPTH-1:0]                      lookup_sched_ready_o,
    output logic [QUEUE_DEPTH-1:0]                      lookup_sched_write_o,
    output logic [QUEUE_DEPTH-1:0]                      lookup_sched_aged_o,
    output logic [QUEUE_DEPTH-1:0]                      lookup_sched_miss_aged_o,
    output logic [QUEUE_DEPTH-1:0]                      lookup_sched_closed_aged_o,
    output logic [QUEUE_DEPTH-1:0]                      lookup_sched_conflict_aged_o,
    output logic [QUEUE_DEPTH-1:0]                      lookup_sched_new_group_o,
    output logic [QUEUE_DEPTH-1:0][      BANK_ID_W-1:0] lookup_sched_bank_o,
    output logic [QUEUE_DEPTH-1:0][         GROUPS-1:0] lookup_sched_group_sel_o,
    output logic [QUEUE_DEPTH-1:0][BANKS_PER_GROUP-1:0] lookup_sched_bank_sel_o,
    output logic [QUEUE_DEPTH-1:0]                      lookup_sched_open_o,
    output logic [QUEUE_DEPTH-1:0]                      lookup_sched_hit_o,
    output logic [QUEUE_DEPTH-1:0][          SLOTS-1:0] lookup_sched_col_slots_o,
    output logic [QUEUE_DEPTH-1:0][          SLOTS-1:0] lookup_sched_act_slots_o,
    output logic [QUEUE_DEPTH-1:0][          SLOTS-1:0] lookup_sched_pre_slots_o,
    output logic [QUEUE_DEPTH-1:0]                      lookup_sched_eligible_o,
    output logic [QUEUE_DEPTH-1:0]                      lookup_sched_head_o,
    output logic [  NUM_BANKS-1:0]                      lookup_sched_hits_o,
    output logic [  NUM_BANKS-1:0]                      lookup_sched_aged_hits_o,
    output logic [  NUM_BANKS-1:0]                      lookup_sched_aged_conflicts_o,
    output logic [  NUM_BANKS-1:0]                      lookup_sched_head_conflict_o,
    output logic [  NUM_BANKS-1:0]                      lookup_sched_head_write_hit_o,
    output logic                                        lookup_sched_head_held_o,
    output logic                                        lookup_sched_head_col_ready_o,
    output logic                                        lookup_sched_head_opening_o,
    output logic                                        lookup_sched_read_ready_o,
    output logic                                        lookup_sched_read_go_o,
    output logic                                        lookup_sched_write_ready_o,
    output logic                                        lookup_sched_write_go_o
);

  // Per entry
  logic [QUEUE_DEPTH-1:0][      BANK_ID_W-1:0] bank_s1;
  logic [QUEUE_DEPTH-1:0][         GROUPS-1:0] group_sel_s1;
  logic [QUEUE_DEPTH-1:0][BANKS_PER_GROUP-1:0] bank_sel_s1;
  logic [QUEUE_DEPTH-1:0]                      open_s1;
  logic [QUEUE_DEPTH-1:0]                      hit_s1;
  logic [QUEUE_DEPTH-1:0]                      new_group_s1;
  logic [QUEUE_DEPTH-1:0][          SLOTS-1:0] col_slots_s1;
  logic [QUEUE_DEPTH-1:0][          SLOTS-1:0] act_slots_s1;
  logic [QUEUE_DEPTH-1:0][          SLOTS-1:0] pre_slots_s1;
  logic [QUEUE_DEPTH-1:0]                      rcd_done_s1;

  // The per-bank state is selected with the queue's registered one-hot bank
  // rather than the address bits, which would otherwise drive every select and
  // bank compare below through a decoder.
  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_entry
    logic [ BG_W-1:0] group;
    logic [SLOTS-1:0] group_col_slots;
    logic             open;
    logic [ROW_W-1:0] row;
    logic [SLOTS-1:0] bank_col_slots;
    logic [SLOTS-1:0] bank_act_slots;
    logic [SLOTS-1:0] bank_pre_slots;

    always_comb begin
      open = 1'b0;
      row = '0;
      bank_col_slots = '0;
      bank_act_slots = '0;
      bank_pre_slots = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        open |= queue_lookup_bank_sel_i[i][b] && track_lookup_open_i[b];
        row |= {ROW_W{queue_lookup_bank_sel_i[i][b]}} & track_lookup_row_i[b];
        bank_col_slots |= {SLOTS{queue_lookup_bank_sel_i[i][b]}} & track_lookup_col_slots_i[b];
        bank_act_slots |= {SLOTS{queue_lookup_bank_sel_i[i][b]}} & track_lookup_act_slots_i[b];
        bank_pre_slots |= {SLOTS{queue_lookup_bank_sel_i[i][b]}} & track_lookup_pre_slots_i[b];
      end
    end

    assign group = queue_lookup_dram_i[i].bg;
    assign bank_s1[i] = {group, queue_lookup_dram_i[i].bank};
    assign group_sel_s1[i] = GROUPS'(1) << group;
    assign bank_sel_s1[i] = BANKS_PER_GROUP'(1) << queue_lookup_dram_i[i].bank;
    assign open_s1[i] = open;
    assign hit_s1[i] = open && (row == queue_lookup_dram_i[i].row);
    assign new_group_s1[i] = (group != sched_lookup_last_group_i);

    assign group_col_slots = queue_lookup_write_i[i] ? track_lookup_wr_slots_i[group]
                                                     : track_lookup_rd_slots_i[group];
    assign col_slots_s1[i] = bank_col_slots & group_col_slots & track_lookup_any_slots_i;
    assign act_slots_s1[i] = bank_act_slots & track_lookup_act_group_slots_i[group]
                             & track_lookup_any_slots_i;
    assign pre_slots_s1[i] = bank_pre_slots & track_lookup_any_slots_i;
    assign rcd_done_s1[i] = |bank_col_slots;
  end

  // Entries whose next command may go
  // A held entry has no ACT, and no PRE either, so only a row hit of it can
  // go, and not while a forced refresh holds its bank.
  logic [QUEUE_DEPTH-1:0] can_go_s1;

  assign can_go_s1 = ~sched_lookup_col_held_i & (hit_s1 | ~sched_lookup_act_held_i);

  // Per bank, over the entries of the current mode
  // Entries that cannot reopen a row close none. The head's own held flag is
  // registered apart and applied in the next stage, which keeps the slow held
  // compare off the head's bank flags. A WR at the head is counted apart from
  // the mode, because it opens its row in read mode as well.
  logic [  NUM_BANKS-1:0] hits_s1;
  logic [  NUM_BANKS-1:0] aged_hits_s1;
  logic [  NUM_BANKS-1:0] aged_conflicts_s1;
  logic [  NUM_BANKS-1:0] head_conflict_s1;
  logic [  NUM_BANKS-1:0] head_write_hit_s1;
  logic [QUEUE_DEPTH-1:0] waiting;

  assign waiting = queue_lookup_ready_i & sched_lookup_eligible_i;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [QUEUE_DEPTH-1:0] here;

    for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_match
      assign here[i] = queue_lookup_bank_sel_i[i][b];
    end

    assign hits_s1[b] = |(here & waiting & hit_s1);
    assign aged_hits_s1[b] = |(here & waiting & queue_lookup_aged_i & hit_s1);
    assign aged_conflicts_s1[b] = |(here & waiting & queue_lookup_aged_i & open_s1 & ~hit_s1
                                    & ~sched_lookup_act_held_i);
    assign head_conflict_s1[b] = |(here & sched_lookup_head_i & open_s1 & ~hit_s1);
    assign head_write_hit_s1[b] = |(here & sched_lookup_head_i & queue_lookup_write_i & hit_s1);
  end

  // Stage 2 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_sched_ready_o          <= '0;
      lookup_sched_write_o          <= '0;
      lookup_sched_aged_o           <= '0;
      lookup_sched_miss_aged_o      <= '0;
      lookup_sched_closed_aged_o    <= '0;
      lookup_sched_conflict_aged_o  <= '0;
      lookup_sched_new_group_o      <= '0;
      lookup_sched_bank_o           <= '0;
      lookup_sched_group_sel_o      <= '0;
      lookup_sched_bank_sel_o       <= '0;
      lookup_sched_open_o           <= '0;
      lookup_sched_hit_o            <= '0;
      lookup_sched_col_slots_o      <= '0;
      lookup_sched_act_slots_o      <= '0;
      lookup_sched_pre_slots_o      <= '0;
      lookup_sched_eligible_o       <= '0;
      lookup_sched_head_o           <= '0;
      lookup_sched_hits_o           <= '0;
      lookup_sched_aged_hits_o      <= '0;
      lookup_sched_aged_conflicts_o <= '0;
      lookup_sched_head_conflict_o  <= '0;
      lookup_sched_head_write_hit_o <= '0;
      lookup_sched_head_held_o      <= 1'b0;
      lookup_sched_head_col_ready_o <= 1'b0;
      lookup_sched_head_opening_o   <= 1'b0;
      lookup_sched_read_ready_o     <= 1'b0;
      lookup_sched_read_go_o        <= 1'b0;
      lookup_sched_write_ready_o    <= 1'b0;
      lookup_sched_write_go_o       <= 1'b0;
    end else if (sched_lookup_enable_i) begin
      lookup_sched_ready_o <= queue_lookup_ready_i;
      lookup_sched_write_o <= queue_lookup_write_i;
      lookup_sched_aged_o <= queue_lookup_aged_i;
      lookup_sched_miss_aged_o <= sched_lookup_pick_aged_i & ~hit_s1;
      lookup_sched_closed_aged_o <= sched_lookup_pick_aged_i & ~open_s1;
      lookup_sched_conflict_aged_o <= sched_lookup_pick_aged_i & open_s1 & ~hit_s1;
      lookup_sched_new_group_o <= new_group_s1;
      lookup_sched_bank_o <= bank_s1;
      lookup_sched_group_sel_o <= group_sel_s1;
      lookup_sched_bank_sel_o <= bank_sel_s1;
      lookup_sched_open_o <= open_s1;
      lookup_sched_hit_o <= hit_s1;
      lookup_sched_col_slots_o <= col_slots_s1;
      lookup_sched_act_slots_o <= act_slots_s1;
      lookup_sched_pre_slots_o <= pre_slots_s1;
      lookup_sched_eligible_o <= sched_lookup_eligible_i;
      lookup_sched_head_o <= sched_lookup_head_i;
      lookup_sched_hits_o <= hits_s1;
      lookup_sched_aged_hits_o <= aged_hits_s1;
      lookup_sched_aged_conflicts_o <= aged_conflicts_s1;
      lookup_sched_head_conflict_o <= head_conflict_s1;
      lookup_sched_head_write_hit_o <= head_write_hit_s1;
      lookup_sched_head_held_o <= |(sched_lookup_head_i & sched_lookup_act_held_i);
      lookup_sched_head_col_ready_o <= |(sched_lookup_head_i & hit_s1 & rcd_done_s1
                                         & ~sched_lookup_col_held_i);
      lookup_sched_head_opening_o <= |(sched_lookup_head_i & queue_lookup_write_i & hit_s1
                                       & ~rcd_done_s1 & ~sched_lookup_col_held_i);
      lookup_sched_read_ready_o <= |(queue_lookup_ready_i & ~queue_lookup_write_i);
      lookup_sched_read_go_o <= |(queue_lookup_ready_i & ~queue_lookup_write_i & can_go_s1);
      lookup_sched_write_ready_o <= |(queue_lookup_ready_i & queue_lookup_write_i);
      lookup_sched_write_go_o <= |(queue_lookup_ready_i & queue_lookup_write_i & can_go_s1);
    end
  end

endmodule
