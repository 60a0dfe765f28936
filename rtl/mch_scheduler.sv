// Command scheduler of one subchannel in three stages. Stage 1 registers, for
// every queue entry, its bank state and the slots the tracker allows, and
// finds the entry of either queue that aged first. Stage 2 picks the oldest
// ready column command and, in parallel, a refresh or the oldest ready ACT or
// PRE, and places both in the four slots. A cycle without a column command can
// take an ACT and a PRE instead. Stage 2 makes up for the tracker being two
// cycles behind by masking and spacing against what it placed in those
// cycles. Stage 3 drives the commands and updates the tracker.
module mch_scheduler
  import mch_pkg::*;
#(
    parameter int QUEUE_DEPTH = 32
) (
    input logic clk,
    input logic rst_n,

    input mch_timing_cfg_t regs_sched_timing_i,
    input mch_sched_cfg_t  regs_sched_cfg_i,
    input logic            phy_sched_init_done_i,
    input logic            phy_sched_hold_i,
    input logic            phy_sched_stall_i,

    input mch_sched_cand_t [QUEUE_DEPTH-1:0]                  queue_sched_rd_cand_i,
    input logic            [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] queue_sched_rd_older_i,
    input mch_sched_cand_t [QUEUE_DEPTH-1:0]                  queue_sched_wr_cand_i,
    input mch_sched_cand_t [QUEUE_DEPTH-1:0]                  queue_sched_mrd_cand_i,
    input logic            [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] queue_sched_wr_older_i,
    input logic            [QUEUE_DEPTH-1:0][  NUM_BANKS-1:0] queue_sched_rd_bank_sel_i,
    input logic            [QUEUE_DEPTH-1:0][  NUM_BANKS-1:0] queue_sched_wr_bank_sel_i,
    input logic            [       QIDX_W:0]                  queue_sched_rd_count_i,
    input logic            [       QIDX_W:0]                  queue_sched_wr_count_i,

    input logic [RET_SLOTS-1:0] rdp_sched_ret_free_i,

    input  mch_ref_req_t ref_sched_req_i,
    output logic         sched_ref_done_o,

    input mch_hot_rows_t                 rh_sched_hot_i,
    input logic                          rh_sched_hot_full_i,
    input logic          [NUM_BANKS-1:0] ref_sched_act_block_i,

    output mch_col_issue_t       sched_queue_issue_o,
    output mch_sched_cmd_t [1:0] sched_phy_cmd_o,
    output logic                 sched_phy_act_scrub_o
);
  localparam int GROUPS = 1 << BG_W;
  localparam int BANKS_PER_GROUP = 1 << BANK_W;
  localparam int SLOTS = SLOTS_PER_CYCLE;

  typedef logic [SLOTS-1:0] slots_t;

  function automatic logic bank_flag(logic [GROUPS-1:0] group_sel,
                                     logic [BANKS_PER_GROUP-1:0] bank_sel,
                                     logic [NUM_BANKS-1:0] flags);
    logic flag;
    flag = 1'b0;
    for (int g = 0; g < GROUPS; g++) begin
      for (int b = 0; b < BANKS_PER_GROUP; b++) begin
        flag |= group_sel[g] && bank_sel[b] && flags[g*BANKS_PER_GROUP+b];
      end
    end
    return flag;
  endfunction

  function automatic logic [NUM_BANKS-1:0] refresh_banks(logic valid, logic all_bank,
                                                         logic [BANK_W-1:0] bank);
    logic [NUM_BANKS-1:0] banks;
    for (int b = 0; b < NUM_BANKS; b++) begin
      banks[b] = all_bank || (BANK_W'(b) == bank);
    end
    return valid ? banks : '0;
  endfunction

  // A hold acts like init not done, and stage 2 sees it in its own cycle so
  // that nothing placed after the alert reaches the DFI. A stall only drops
  // what stage 2 placed, so the banks and the tracker's counters run on.
  logic sched_run;
  logic sched_drop;

  assign sched_run  = phy_sched_init_done_i && !phy_sched_hold_i;
  assign sched_drop = phy_sched_hold_i || phy_sched_stall_i;

  // Tracker
  mch_sched_cmd_t col_s3;
  mch_sched_cmd_t other_s3;

  // Kinds of the stage 3 commands. The read, write, pre and act flags are
  // valid only with their command, the others are qualified where they are used.
  typedef struct packed {
    logic read;
    logic write;
    logic pre;
  } col_kind_t;

  typedef struct packed {
    logic one;
    logic all;
    logic index;
    logic act;
    logic refresh;
  } other_kind_t;

  // Stage 3 flags of the marks, registered apart from the kind flags above,
  // which feed the tracker and the in-flight table
  typedef struct packed {
    logic column;
    logic pre;
    logic act;
    logic one;
    logic all;
    logic index;
    logic act_write;
  } mark_kind_t;

  col_kind_t                                col_kind_s3;
  other_kind_t                              other_kind_s3;
  logic        [QUEUE_DEPTH-1:0]            rq_picked_s3;
  logic        [QUEUE_DEPTH-1:0]            wq_picked_s3;

  logic        [  NUM_BANKS-1:0]            track_open;
  logic        [  NUM_BANKS-1:0][ROW_W-1:0] track_row;
  slots_t      [  NUM_BANKS-1:0]            track_act_slots;
  slots_t      [  NUM_BANKS-1:0]            track_pre_slots;
  slots_t      [  NUM_BANKS-1:0]            track_col_slots;
  slots_t      [     GROUPS-1:0]            track_rd_slots;
  slots_t      [     GROUPS-1:0]            track_wr_slots;
  slots_t      [     GROUPS-1:0]            track_act_group_slots;
  slots_t      [            2:0]            track_faw_slots;
  slots_t                                   track_refsb_slots;
  slots_t                                   track_unused_mrw_slots;
  slots_t                                   track_any_slots;

  mch_bank_tracker u_tracker (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .regs_track_timing_i          (regs_sched_timing_i),
      .phy_track_init_done_i        (sched_run),
      .sched_track_cmd_i            ({other_s3, col_s3}),
      .track_sched_open_o           (track_open),
      .track_sched_row_o            (track_row),
      .track_sched_act_slots_o      (track_act_slots),
      .track_sched_pre_slots_o      (track_pre_slots),
      .track_sched_col_slots_o      (track_col_slots),
      .track_sched_rd_slots_o       (track_rd_slots),
      .track_sched_wr_slots_o       (track_wr_slots),
      .track_sched_act_group_slots_o(track_act_group_slots),
      .track_sched_faw_slots_o      (track_faw_slots),
      .track_sched_refsb_slots_o    (track_refsb_slots),
      .track_sched_mrw_slots_o      (track_unused_mrw_slots),
      .track_sched_any_slots_o      (track_any_slots)
  );

  // Stage 1: write queue candidates
  // An entry offers its WR when the write may issue, otherwise its merge RD.
  logic           [QUEUE_DEPTH-1:0] wq_ready_s1;
  logic           [QUEUE_DEPTH-1:0] wq_write_s1;
  logic           [QUEUE_DEPTH-1:0] wq_aged_s1;
  mch_dram_addr_t [QUEUE_DEPTH-1:0] wq_dram_s1;
  logic           [QUEUE_DEPTH-1:0] rq_ready_s1;
  logic           [QUEUE_DEPTH-1:0] rq_aged_s1;
  mch_dram_addr_t [QUEUE_DEPTH-1:0] rq_dram_s1;

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_candidate
    assign wq_write_s1[i] = queue_sched_wr_cand_i[i].ready;
    assign wq_ready_s1[i] = queue_sched_wr_cand_i[i].ready || queue_sched_mrd_cand_i[i].ready;
    assign wq_aged_s1[i]  = wq_write_s1[i] ? queue_sched_wr_cand_i[i].aged
                                           : queue_sched_mrd_cand_i[i].aged;
    assign wq_dram_s1[i]  = wq_write_s1[i] ? queue_sched_wr_cand_i[i].dram
                                           : queue_sched_mrd_cand_i[i].dram;
    assign rq_ready_s1[i] = queue_sched_rd_cand_i[i].ready;
    assign rq_aged_s1[i] = queue_sched_rd_cand_i[i].aged;
    assign rq_dram_s1[i] = queue_sched_rd_cand_i[i].dram;
  end

  // Stage 1: write queue aging order
  // Host writes age in the order they came in, but a placed scrub counts as
  // aged at once, ahead of host writes that came in before it. For each host
  // entry we keep a bit that says the scrub aged in an earlier cycle. It
  // follows the aged flags until both are set and then holds. Between two
  // aged entries the scrub goes first when it aged in an earlier cycle, and
  // otherwise the insertion order stands, ties included.
  localparam int SCRUB = QUEUE_DEPTH - 1;

  logic [      SCRUB-1:0]                  scrub_aged_first_q;
  logic [      SCRUB-1:0]                  scrub_both_aged;
  logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] wq_older_s1;

  assign scrub_both_aged = wq_aged_s1[SCRUB-1:0] & {SCRUB{wq_aged_s1[SCRUB]}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_aged_first_q <= '0;
    end else begin
      for (int j = 0; j < SCRUB; j++) begin
        if (!scrub_both_aged[j]) begin
          scrub_aged_first_q[j] <= wq_aged_s1[SCRUB];
        end
      end
    end
  end

  always_comb begin
    wq_older_s1 = queue_sched_wr_older_i;
    for (int j = 0; j < SCRUB; j++) begin
      if (scrub_both_aged[j] && scrub_aged_first_q[j]) begin
        wq_older_s1[j][SCRUB] = 1'b1;
        wq_older_s1[SCRUB][j] = 1'b0;
      end
    end
  end

  // Stage 1: row-hammer holds
  // The compare against the hot rows is registered with the other stage 1
  // flags, so a hold reaches the select one cycle after its input.
  logic [QUEUE_DEPTH-1:0] rq_held_s1;
  logic [QUEUE_DEPTH-1:0] wq_held_s1;
  logic [QUEUE_DEPTH-1:0] rq_held_s2;
  logic [QUEUE_DEPTH-1:0] wq_held_s2;

  function automatic logic act_held(logic [BG_W-1:0] bg, logic [BANK_W-1:0] bank,
                                    logic [ROW_W-1:0] row, mch_hot_rows_t hot, logic hot_full,
                                    logic [NUM_BANKS-1:0] blocked);
    logic held;
    held = hot_full || blocked[{bg, bank}];
    for (int h = 0; h < RH_HOT_ROWS; h++) begin
      held |= hot[h].valid && (hot[h].bg == bg) && (hot[h].bank == bank) && (hot[h].row == row);
    end
    return held;
  endfunction

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_held
    assign rq_held_s1[i] = act_held(
        rq_dram_s1[i].bg,
        rq_dram_s1[i].bank,
        rq_dram_s1[i].row,
        rh_sched_hot_i,
        rh_sched_hot_full_i,
        ref_sched_act_block_i
    );
    assign wq_held_s1[i] = act_held(
        wq_dram_s1[i].bg,
        wq_dram_s1[i].bank,
        wq_dram_s1[i].row,
        rh_sched_hot_i,
        rh_sched_hot_full_i,
        ref_sched_act_block_i
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_held_s2 <= '0;
      wq_held_s2 <= '0;
    end else if (phy_sched_init_done_i) begin
      rq_held_s2 <= rq_held_s1;
      wq_held_s2 <= wq_held_s1;
    end
  end

  // Stage 1: aging order and head
  logic [QUEUE_DEPTH-1:0] rq_head_s1;
  logic [QUEUE_DEPTH-1:0] wq_head_s1;
  logic                   head_merge_s1;
  logic                   head_read_s1;
  logic                   head_write_s1;

  mch_sched_order #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_order (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .sched_order_rq_ready_i  (rq_ready_s1),
      .sched_order_rq_aged_i   (rq_aged_s1),
      .queue_order_rd_older_i  (queue_sched_rd_older_i),
      .sched_order_wq_ready_i  (wq_ready_s1),
      .sched_order_wq_aged_i   (wq_aged_s1),
      .sched_order_wq_write_i  (wq_write_s1),
      .queue_order_wr_older_i  (wq_older_s1),
      .order_sched_rq_head_o   (rq_head_s1),
      .order_sched_wq_head_o   (wq_head_s1),
      .order_sched_head_merge_o(head_merge_s1),
      .order_sched_head_read_o (head_read_s1),
      .order_sched_head_write_o(head_write_s1)
  );

  // While a merge read is at the head, aged host reads lose their class so
  // that ties between the queues go to the merge read.
  logic [QUEUE_DEPTH-1:0] rq_pick_aged_s1;

  assign rq_pick_aged_s1 = rq_aged_s1 & {QUEUE_DEPTH{!head_merge_s1}};

  // Stage 1: entries of the next cycle's mode
  // The next mode comes from stage 2 registers alone, so it is known early
  // in the cycle and the lookups can filter on it. Merge reads keep a write
  // drain going when no WR can issue.
  logic                   run_s2;
  logic                   place_s2;
  logic                   drain_q;
  logic                   write_mode_next;
  logic                   write_mode_s1;
  logic                   mrd_in_write_mode_s1;
  logic [QUEUE_DEPTH-1:0] rq_eligible_s1;
  logic [QUEUE_DEPTH-1:0] wq_eligible_s1;

  logic                   write_mode_s2;

  assign place_s2 = run_s2 && !phy_sched_hold_i;
  assign write_mode_s1 = place_s2 ? write_mode_next : drain_q;
  assign mrd_in_write_mode_s1 = !(|(wq_ready_s1 & wq_write_s1));
  assign rq_eligible_s1 = {QUEUE_DEPTH{!write_mode_s1}};
  assign wq_eligible_s1 = write_mode_s1 ? (wq_write_s1 | {QUEUE_DEPTH{mrd_in_write_mode_s1}})
                                        : ~wq_write_s1;

  // Stage 1: lookups
  logic   [       BG_W-1:0]                      last_group_q;

  logic   [QUEUE_DEPTH-1:0]                      rq_ready_s2;
  logic   [QUEUE_DEPTH-1:0]                      rq_unused_write_s2;
  logic   [QUEUE_DEPTH-1:0]                      rq_aged_s2;
  logic   [QUEUE_DEPTH-1:0]                      rq_miss_aged_s2;
  logic   [QUEUE_DEPTH-1:0]                      rq_closed_aged_s2;
  logic   [QUEUE_DEPTH-1:0]                      rq_conflict_aged_s2;
  logic   [QUEUE_DEPTH-1:0]                      rq_new_group_s2;
  logic   [QUEUE_DEPTH-1:0][      BANK_ID_W-1:0] rq_bank_s2;
  logic   [QUEUE_DEPTH-1:0][         GROUPS-1:0] rq_group_sel_s2;
  logic   [QUEUE_DEPTH-1:0][BANKS_PER_GROUP-1:0] rq_bank_sel_s2;
  logic   [QUEUE_DEPTH-1:0]                      rq_open_s2;
  logic   [QUEUE_DEPTH-1:0]                      rq_hit_s2;
  slots_t [QUEUE_DEPTH-1:0]                      rq_col_slots_s2;
  slots_t [QUEUE_DEPTH-1:0]                      rq_act_slots_s2;
  slots_t [QUEUE_DEPTH-1:0]                      rq_pre_slots_s2;
  logic   [QUEUE_DEPTH-1:0]                      rq_eligible_s2;
  logic   [QUEUE_DEPTH-1:0]                      rq_head_s2;
  logic   [  NUM_BANKS-1:0]                      rq_hits_s2;
  logic   [  NUM_BANKS-1:0]                      rq_aged_hits_s2;
  logic   [  NUM_BANKS-1:0]                      rq_aged_conflicts_s2;
  logic   [  NUM_BANKS-1:0]                      rq_head_conflict_s2;
  logic                                          rq_any_ready_s2;
  logic                                          rq_any_go_s2;
  logic                                          rq_unused_write_ready_s2;

  logic   [QUEUE_DEPTH-1:0]                      wq_ready_s2;
  logic   [QUEUE_DEPTH-1:0]                      wq_write_s2;
  logic   [QUEUE_DEPTH-1:0]                      wq_aged_s2;
  logic   [QUEUE_DEPTH-1:0]                      wq_miss_aged_s2;
  logic   [QUEUE_DEPTH-1:0]                      wq_closed_aged_s2;
  logic   [QUEUE_DEPTH-1:0]                      wq_conflict_aged_s2;
  logic   [QUEUE_DEPTH-1:0]                      wq_new_group_s2;
  logic   [QUEUE_DEPTH-1:0][      BANK_ID_W-1:0] wq_bank_s2;
  logic   [QUEUE_DEPTH-1:0][         GROUPS-1:0] wq_group_sel_s2;
  logic   [QUEUE_DEPTH-1:0][BANKS_PER_GROUP-1:0] wq_bank_sel_s2;
  logic   [QUEUE_DEPTH-1:0]                      wq_open_s2;
  logic   [QUEUE_DEPTH-1:0]                      wq_hit_s2;
  slots_t [QUEUE_DEPTH-1:0]                      wq_col_slots_s2;
  slots_t [QUEUE_DEPTH-1:0]                      wq_act_slots_s2;
  slots_t [QUEUE_DEPTH-1:0]                      wq_pre_slots_s2;
  logic   [QUEUE_DEPTH-1:0]                      wq_eligible_s2;
  logic   [QUEUE_DEPTH-1:0]                      wq_head_s2;
  logic   [  NUM_BANKS-1:0]                      wq_hits_s2;
  logic   [  NUM_BANKS-1:0]                      wq_aged_hits_s2;
  logic   [  NUM_BANKS-1:0]                      wq_aged_conflicts_s2;
  logic   [  NUM_BANKS-1:0]                      wq_head_conflict_s2;
  logic                                          mrd_any_ready_s2;
  logic                                          mrd_any_go_s2;
  logic                                          wr_any_ready_s2;
  logic                                          wr_any_go_s2;
  logic   [  NUM_BANKS-1:0]                      rq_unused_head_write_hit_s2;
  logic   [  NUM_BANKS-1:0]                      wq_head_write_hit_s2;
  logic                                          rq_head_held_s2;
  logic                                          wq_head_held_s2;
  logic                                          head_col_ready_s2;
  logic                                          head_opening_s2;
  logic                                          rq_unused_head_col_ready_s2;
  logic                                          rq_unused_head_opening_s2;
  logic                                          rq_unused_write_go_s2;
  logic   [QUEUE_DEPTH-1:0]                      rq_act_held_s1;
  logic   [QUEUE_DEPTH-1:0]                      wq_act_held_s1;
  logic   [QUEUE_DEPTH-1:0]                      wq_col_held_s1;
  logic   [QUEUE_DEPTH-1:0]                      rq_col_held_s1;

  mch_sched_lookup #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_rq_lookup (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .sched_lookup_enable_i         (sched_run),
      .queue_lookup_ready_i          (rq_ready_s1),
      .queue_lookup_write_i          ('0),
      .queue_lookup_aged_i           (rq_aged_s1),
      .sched_lookup_pick_aged_i      (rq_pick_aged_s1),
      .queue_lookup_dram_i           (rq_dram_s1),
      .queue_lookup_bank_sel_i       (queue_sched_rd_bank_sel_i),
      .sched_lookup_eligible_i       (rq_eligible_s1),
      .sched_lookup_head_i           (rq_head_s1),
      .sched_lookup_last_group_i     (last_group_q),
      .sched_lookup_act_held_i       (rq_act_held_s1),
      .sched_lookup_col_held_i       (rq_col_held_s1),
      .track_lookup_open_i           (track_open),
      .track_lookup_row_i            (track_row),
      .track_lookup_act_slots_i      (track_act_slots),
      .track_lookup_pre_slots_i      (track_pre_slots),
      .track_lookup_col_slots_i      (track_col_slots),
      .track_lookup_rd_slots_i       (track_rd_slots),
      .track_lookup_wr_slots_i       (track_wr_slots),
      .track_lookup_act_group_slots_i(track_act_group_slots),
      .track_lookup_any_slots_i      (track_any_slots),
      .lookup_sched_ready_o          (rq_ready_s2),
      .lookup_sched_write_o          (rq_unused_write_s2),
      .lookup_sched_aged_o           (rq_aged_s2),
      .lookup_sched_miss_aged_o      (rq_miss_aged_s2),
      .lookup_sched_closed_aged_o    (rq_closed_aged_s2),
      .lookup_sched_conflict_aged_o  (rq_conflict_aged_s2),
      .lookup_sched_new_group_o      (rq_new_group_s2),
      .lookup_sched_bank_o           (rq_bank_s2),
      .lookup_sched_group_sel_o      (rq_group_sel_s2),
      .lookup_sched_bank_sel_o       (rq_bank_sel_s2),
      .lookup_sched_open_o           (rq_open_s2),
      .lookup_sched_hit_o            (rq_hit_s2),
      .lookup_sched_col_slots_o      (rq_col_slots_s2),
      .lookup_sched_act_slots_o      (rq_act_slots_s2),
      .lookup_sched_pre_slots_o      (rq_pre_slots_s2),
      .lookup_sched_eligible_o       (rq_eligible_s2),
      .lookup_sched_head_o           (rq_head_s2),
      .lookup_sched_hits_o           (rq_hits_s2),
      .lookup_sched_aged_hits_o      (rq_aged_hits_s2),
      .lookup_sched_aged_conflicts_o (rq_aged_conflicts_s2),
      .lookup_sched_head_conflict_o  (rq_head_conflict_s2),
      .lookup_sched_head_write_hit_o (rq_unused_head_write_hit_s2),
      .lookup_sched_head_held_o      (rq_head_held_s2),
      .lookup_sched_head_col_ready_o (rq_unused_head_col_ready_s2),
      .lookup_sched_head_opening_o   (rq_unused_head_opening_s2),
      .lookup_sched_read_ready_o     (rq_any_ready_s2),
      .lookup_sched_read_go_o        (rq_any_go_s2),
      .lookup_sched_write_ready_o    (rq_unused_write_ready_s2),
      .lookup_sched_write_go_o       (rq_unused_write_go_s2)
  );

  mch_sched_lookup #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_wq_lookup (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .sched_lookup_enable_i         (sched_run),
      .queue_lookup_ready_i          (wq_ready_s1),
      .queue_lookup_write_i          (wq_write_s1),
      .queue_lookup_aged_i           (wq_aged_s1),
      .sched_lookup_pick_aged_i      (wq_aged_s1),
      .queue_lookup_dram_i           (wq_dram_s1),
      .queue_lookup_bank_sel_i       (queue_sched_wr_bank_sel_i),
      .sched_lookup_eligible_i       (wq_eligible_s1),
      .sched_lookup_head_i           (wq_head_s1),
      .sched_lookup_last_group_i     (last_group_q),
      .sched_lookup_act_held_i       (wq_act_held_s1),
      .sched_lookup_col_held_i       (wq_col_held_s1),
      .track_lookup_open_i           (track_open),
      .track_lookup_row_i            (track_row),
      .track_lookup_act_slots_i      (track_act_slots),
      .track_lookup_pre_slots_i      (track_pre_slots),
      .track_lookup_col_slots_i      (track_col_slots),
      .track_lookup_rd_slots_i       (track_rd_slots),
      .track_lookup_wr_slots_i       (track_wr_slots),
      .track_lookup_act_group_slots_i(track_act_group_slots),
      .track_lookup_any_slots_i      (track_any_slots),
      .lookup_sched_ready_o          (wq_ready_s2),
      .lookup_sched_write_o          (wq_write_s2),
      .lookup_sched_aged_o           (wq_aged_s2),
      .lookup_sched_miss_aged_o      (wq_miss_aged_s2),
      .lookup_sched_closed_aged_o    (wq_closed_aged_s2),
      .lookup_sched_conflict_aged_o  (wq_conflict_aged_s2),
      .lookup_sched_new_group_o      (wq_new_group_s2),
      .lookup_sched_bank_o           (wq_bank_s2),
      .lookup_sched_group_sel_o      (wq_group_sel_s2),
      .lookup_sched_bank_sel_o       (wq_bank_sel_s2),
      .lookup_sched_open_o           (wq_open_s2),
      .lookup_sched_hit_o            (wq_hit_s2),
      .lookup_sched_col_slots_o      (wq_col_slots_s2),
      .lookup_sched_act_slots_o      (wq_act_slots_s2),
      .lookup_sched_pre_slots_o      (wq_pre_slots_s2),
      .lookup_sched_eligible_o       (wq_eligible_s2),
      .lookup_sched_head_o           (wq_head_s2),
      .lookup_sched_hits_o           (wq_hits_s2),
      .lookup_sched_aged_hits_o      (wq_aged_hits_s2),
      .lookup_sched_aged_conflicts_o (wq_aged_conflicts_s2),
      .lookup_sched_head_conflict_o  (wq_head_conflict_s2),
      .lookup_sched_head_write_hit_o (wq_head_write_hit_s2),
      .lookup_sched_head_held_o      (wq_head_held_s2),
      .lookup_sched_head_col_ready_o (head_col_ready_s2),
      .lookup_sched_head_opening_o   (head_opening_s2),
      .lookup_sched_read_ready_o     (mrd_any_ready_s2),
      .lookup_sched_read_go_o        (mrd_any_go_s2),
      .lookup_sched_write_ready_o    (wr_any_ready_s2),
      .lookup_sched_write_go_o       (wr_any_go_s2)
  );

  // Stage 1: refresh
  // The refresh needs its banks closed first, so it asks for a PREAB or PRESB
  // while any of them is open and for the REF once all are closed.
  logic   [NUM_BANKS-1:0] ref_banks_s1;
  logic                   ref_close_s1;
  slots_t                 ref_close_slots_s1;
  slots_t                 ref_refresh_slots_s1;

  assign ref_banks_s1 = refresh_banks(
      ref_sched_req_i.valid, ref_sched_req_i.all_bank, ref_sched_req_i.bank
  );
  assign ref_close_s1 = |(ref_banks_s1 & track_open);

  // Each entry's bank against the refresh, registered for the selects
  logic [QUEUE_DEPTH-1:0][BANK_ID_W-1:0] rq_bank_s1;
  logic [QUEUE_DEPTH-1:0][BANK_ID_W-1:0] wq_bank_s1;
  logic [QUEUE_DEPTH-1:0]                rq_in_ref_s1;
  logic [QUEUE_DEPTH-1:0]                wq_in_ref_s1;

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_entry_bank
    assign rq_bank_s1[i]   = {rq_dram_s1[i].bg, rq_dram_s1[i].bank};
    assign wq_bank_s1[i]   = {wq_dram_s1[i].bg, wq_dram_s1[i].bank};
    assign rq_in_ref_s1[i] = ref_banks_s1[rq_bank_s1[i]];
    assign wq_in_ref_s1[i] = ref_banks_s1[wq_bank_s1[i]];
  end

  // Entries that get no ACT or PRE, and WRs that a forced refresh stops
  assign rq_act_held_s1 = rq_held_s1 | rq_in_ref_s1;
  assign wq_act_held_s1 = wq_held_s1 | wq_in_ref_s1;
  assign wq_col_held_s1 = wq_in_ref_s1 & {QUEUE_DEPTH{ref_sched_req_i.force_now}};
  assign rq_col_held_s1 = rq_in_ref_s1 & {QUEUE_DEPTH{ref_sched_req_i.force_now}};

  always_comb begin
    ref_close_slots_s1   = track_any_slots;
    ref_refresh_slots_s1 = track_any_slots & (ref_sched_req_i.all_bank ? '1 : track_refsb_slots);
    for (int b = 0; b < NUM_BANKS; b++) begin
      ref_close_slots_s1 &= track_pre_slots[b] | {SLOTS{!(ref_banks_s1[b] && track_open[b])}};
      ref_refresh_slots_s1 &= track_act_slots[b] | {SLOTS{!ref_banks_s1[b]}};
    end
  end

  // Stage 2 registers of our own
  mch_ref_req_t                   ref_s2;
  logic                           ref_close_s2;
  slots_t                         ref_slots_s2;
  logic         [  RET_SLOTS-1:0] ret_free_s2;
  slots_t       [            2:0] faw_slots_s2;
  logic         [       QIDX_W:0] rd_count_s2;
  logic         [       QIDX_W:0] wr_count_s2;
  logic         [QUEUE_DEPTH-1:0] rq_in_ref_s2;
  logic         [QUEUE_DEPTH-1:0] wq_in_ref_s2;
  logic         [QUEUE_DEPTH-1:0] rq_pick_aged_s2;
  logic                           head_read_s2;
  logic                           head_write_s2;
  logic                           head_merge_s2;
  logic         [  NUM_BANKS-1:0] head_read_bank_s1;
  logic         [  NUM_BANKS-1:0] head_read_bank_s2;
  logic         [  NUM_BANKS-1:0] bank_col_ready_s1;
  logic         [  NUM_BANKS-1:0] bank_col_ready_s2;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_col_ready
    assign bank_col_ready_s1[b] = track_col_slots[b][0];
  end

  // Bank of a RD or merge read at the head
  always_comb begin
    head_read_bank_s1 = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      head_read_bank_s1 |= queue_sched_rd_bank_sel_i[i] & {NUM_BANKS{rq_head_s1[i]}};
      head_read_bank_s1 |= queue_sched_wr_bank_sel_i[i]
                           & {NUM_BANKS{wq_head_s1[i] && !wq_write_s1[i]}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_s2 <= 1'b0;
    end else if (run_s2 != sched_run) begin
      run_s2 <= sched_run;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_s2            <= '0;
      rq_in_ref_s2      <= '0;
      wq_in_ref_s2      <= '0;
      ref_close_s2      <= 1'b0;
      ref_slots_s2      <= '0;
      ret_free_s2       <= '0;
      faw_slots_s2      <= '0;
      rd_count_s2       <= '0;
      wr_count_s2       <= '0;
      rq_pick_aged_s2   <= '0;
      head_read_s2      <= 1'b0;
      head_write_s2     <= 1'b0;
      head_merge_s2     <= 1'b0;
      head_read_bank_s2 <= '0;
      bank_col_ready_s2 <= '0;
    end else if (sched_run) begin
      ref_s2            <= ref_sched_req_i;
      rq_in_ref_s2      <= rq_in_ref_s1;
      wq_in_ref_s2      <= wq_in_ref_s1;
      ref_close_s2      <= ref_close_s1;
      ref_slots_s2      <= ref_close_s1 ? ref_close_slots_s1 : ref_refresh_slots_s1;
      ret_free_s2       <= rdp_sched_ret_free_i;
      faw_slots_s2      <= track_faw_slots;
      rd_count_s2       <= queue_sched_rd_count_i;
      wr_count_s2       <= queue_sched_wr_count_i;
      rq_pick_aged_s2   <= rq_pick_aged_s1;
      head_read_s2      <= head_read_s1;
      head_write_s2     <= head_write_s1;
      head_merge_s2     <= head_merge_s1;
      head_read_bank_s2 <= head_read_bank_s1;
      bank_col_ready_s2 <= bank_col_ready_s1;
    end
  end

  logic unused_config;
  assign unused_config = ^{regs_sched_cfg_i.age_cap, rq_unused_write_s2, rq_unused_write_ready_s2,
                           rq_unused_head_col_ready_s2, rq_unused_head_opening_s2,
                           rq_unused_write_go_s2,
                           rq_unused_head_write_hit_s2,
                           track_unused_mrw_slots};

  // Stage 2: commands in flight
  logic   [  NUM_BANKS-1:0] busy_any;
  logic   [QUEUE_DEPTH-1:0] rq_col_busy;
  logic   [QUEUE_DEPTH-1:0] rq_page_busy;
  logic   [QUEUE_DEPTH-1:0] wq_col_busy;
  logic   [QUEUE_DEPTH-1:0] wq_page_busy;
  logic                     refresh_in_flight;
  logic   [QUEUE_DEPTH-1:0] rq_picked;
  logic   [QUEUE_DEPTH-1:0] wq_picked;
  logic   [  RET_SLOTS-1:0] ret_named;
  logic   [QUEUE_DEPTH-1:0] rq_col_fits;
  logic   [QUEUE_DEPTH-1:0] wq_col_fits;
  logic   [QUEUE_DEPTH-1:0] rq_act_fits;
  logic   [QUEUE_DEPTH-1:0] wq_act_fits;
  slots_t [     GROUPS-1:0] rd_bypass;
  slots_t [     GROUPS-1:0] wr_bypass;
  slots_t [     GROUPS-1:0] act_bypass;
  slots_t                   faw_slots;

  mch_sched_flight #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_flight (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .regs_flight_timing_i        (regs_sched_timing_i),
      .sched_flight_enable_i       (sched_run),
      .sched_flight_col_i          (col_s3),
      .sched_flight_other_i        (other_s3),
      .sched_flight_col_read_i     (col_kind_s3.read),
      .sched_flight_col_write_i    (col_kind_s3.write),
      .sched_flight_col_pre_i      (col_kind_s3.pre),
      .sched_flight_other_one_i    (other_s3.valid && other_kind_s3.one),
      .sched_flight_other_all_i    (other_s3.valid && other_kind_s3.all),
      .sched_flight_other_index_i  (other_s3.valid && other_kind_s3.index),
      .sched_flight_other_act_i    (other_kind_s3.act),
      .sched_flight_other_refresh_i(other_s3.valid && other_kind_s3.refresh),
      .sched_flight_rq_picked_i    (rq_picked_s3),
      .sched_flight_wq_picked_i    (wq_picked_s3),
      .sched_flight_faw_slots_i    (faw_slots_s2),
      .sched_flight_rq_bank_s1_i   (rq_bank_s1),
      .sched_flight_wq_bank_s1_i   (wq_bank_s1),
      .sched_flight_wq_write_s1_i  (wq_write_s1),
      .sched_flight_rq_bank_i      (rq_bank_s2),
      .sched_flight_wq_bank_i      (wq_bank_s2),
      .sched_flight_wq_write_i     (wq_write_s2),
      .flight_sched_busy_any_o     (busy_any),
      .flight_sched_rq_col_busy_o  (rq_col_busy),
      .flight_sched_rq_page_busy_o (rq_page_busy),
      .flight_sched_wq_col_busy_o  (wq_col_busy),
      .flight_sched_wq_page_busy_o (wq_page_busy),
      .flight_sched_refresh_o      (refresh_in_flight),
      .flight_sched_rq_picked_o    (rq_picked),
      .flight_sched_wq_picked_o    (wq_picked),
      .flight_sched_ret_named_o    (ret_named),
      .flight_sched_rq_col_fits_o  (rq_col_fits),
      .flight_sched_wq_col_fits_o  (wq_col_fits),
      .flight_sched_rq_act_fits_o  (rq_act_fits),
      .flight_sched_wq_act_fits_o  (wq_act_fits),
      .flight_sched_rd_slots_o     (rd_bypass),
      .flight_sched_wr_slots_o     (wr_bypass),
      .flight_sched_act_slots_o    (act_bypass),
      .flight_sched_faw_slots_o    (faw_slots)
  );

  // Stage 2: return slot
  logic [RET_SLOTS-1:0] ret_open;
  logic ret_available;
  logic [RET_IDX_W-1:0] ret_slot;

  assign ret_open = ret_free_s2 & ~ret_named;
  assign ret_available = |ret_open;

  always_comb begin
    ret_slot = '0;
    for (int s = RET_SLOTS - 1; s >= 0; s--) begin
      if (ret_open[s]) begin
        ret_slot = RET_IDX_W'(s);
      end
    end
  end

  // Stage 2: bank policy
  logic [  NUM_BANKS-1:0] ref_banks;
  logic [  NUM_BANKS-1:0] hits_waiting;
  logic [  NUM_BANKS-1:0] aged_hits_waiting;
  logic [  NUM_BANKS-1:0] aged_conflicts;
  logic [  NUM_BANKS-1:0] aged_closing;
  logic [  NUM_BANKS-1:0] head_closing;
  logic [  NUM_BANKS-1:0] closing;
  logic [QUEUE_DEPTH-1:0] rq_col_blocked;
  logic [QUEUE_DEPTH-1:0] wq_col_blocked;

  assign ref_banks = refresh_banks(ref_s2.valid, ref_s2.all_bank, ref_s2.bank);
  // An aged WR at the head opens its row in read mode too, and its hit keeps
  // reads to other rows from closing that row before its WR. An aged RD or
  // merge read at the head opens its row in write mode, and there its bank is
  // kept from the PREs of WRs, because the lookups see no read hits in write
  // mode while WRs are ready.
  logic [NUM_BANKS-1:0] head_read_keep;

  assign head_read_keep = head_read_bank_s2 & {NUM_BANKS{head_read_s2 && write_mode_s2}};
  assign hits_waiting = rq_hits_s2 | wq_hits_s2 | wq_head_write_hit_s2 | head_read_keep;
  assign aged_hits_waiting = rq_aged_hits_s2 | wq_aged_hits_s2 | wq_head_write_hit_s2
                             | head_read_keep;
  assign aged_conflicts = rq_aged_conflicts_s2 | wq_aged_conflicts_s2;

  // Aged hits go before aged conflicts. Otherwise two aged entries to
  // different rows of one bank keep closing each other's row. The head is
  // the exception, and its bank is closed even with aged hits waiting, which
  // bounds its wait by one row miss.
  assign aged_closing = aged_conflicts & ~aged_hits_waiting;
  assign head_closing = (rq_head_conflict_s2 & {NUM_BANKS{!rq_head_held_s2}})
                        | (wq_head_conflict_s2 & {NUM_BANKS{!wq_head_held_s2}});

  // A forced refresh and an aged conflict both stop column commands to the
  // banks they must close. Each RD restarts tRTP, so a stream of row hits
  // would otherwise hold the PRE off for good.
  assign closing = aged_closing | head_closing;

  // Per entry, read through the one-hot bank of the lookup
  logic [QUEUE_DEPTH-1:0] rq_hits_waiting;
  logic [QUEUE_DEPTH-1:0] rq_aged_hits_waiting;
  logic [QUEUE_DEPTH-1:0] wq_hits_waiting;
  logic [QUEUE_DEPTH-1:0] wq_aged_hits_waiting;

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_bank_flags
    assign rq_col_blocked[i] = (ref_s2.force_now && rq_in_ref_s2[i]) || bank_flag(
        rq_group_sel_s2[i], rq_bank_sel_s2[i], closing
    );
    assign wq_col_blocked[i] = (ref_s2.force_now && wq_in_ref_s2[i]) || bank_flag(
        wq_group_sel_s2[i], wq_bank_sel_s2[i], closing
    );
    assign rq_hits_waiting[i] = bank_flag(rq_group_sel_s2[i], rq_bank_sel_s2[i], hits_waiting);
    assign wq_hits_waiting[i] = bank_flag(wq_group_sel_s2[i], wq_bank_sel_s2[i], hits_waiting);
    assign rq_aged_hits_waiting[i] = bank_flag(
        rq_group_sel_s2[i], rq_bank_sel_s2[i], aged_hits_waiting
    );
    assign wq_aged_hits_waiting[i] = bank_flag(
        wq_group_sel_s2[i], wq_bank_sel_s2[i], aged_hits_waiting
    );
  end


  // Stage 2: column command
  logic   [QUEUE_DEPTH-1:0] wq_col_eligible_s2;
  logic                     col_place;
  logic   [QUEUE_DEPTH-1:0] rq_col_grant;
  logic   [QUEUE_DEPTH-1:0] wq_col_grant;
  logic                     col_from_wq;
  logic   [     QIDX_W-1:0] col_index;
  logic   [  BANK_ID_W-1:0] col_bank;
  logic                     col_write;
  slots_t                   col_start;
  logic   [ SLOT_IDX_W-1:0] col_slot;
  logic                     col_in_ref;
  logic   [      COL_W-1:0] col_column;

  mch_sched_column #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_column (
      .sched_column_run_i          (run_s2),
      .sched_column_ret_available_i(ret_available),
      .queue_column_rd_cand_i      (queue_sched_rd_cand_i),
      .queue_column_wr_cand_i      (queue_sched_wr_cand_i),
      .queue_column_mrd_cand_i     (queue_sched_mrd_cand_i),
      .queue_column_rd_older_i     (queue_sched_rd_older_i),
      .queue_column_wr_older_i     (wq_older_s1),
      .rq_column_eligible_i        (rq_eligible_s2),
      .rq_column_ready_i           (rq_ready_s2),
      .rq_column_hit_i             (rq_hit_s2),
      .rq_column_aged_i            (rq_pick_aged_s2),
      .rq_column_new_group_i       (rq_new_group_s2),
      .rq_column_bank_i            (rq_bank_s2),
      .rq_column_slots_i           (rq_col_slots_s2),
      .wq_column_eligible_i        (wq_col_eligible_s2),
      .wq_column_ready_i           (wq_ready_s2),
      .wq_column_hit_i             (wq_hit_s2),
      .wq_column_aged_i            (wq_aged_s2),
      .wq_column_new_group_i       (wq_new_group_s2),
      .wq_column_write_i           (wq_write_s2),
      .wq_column_bank_i            (wq_bank_s2),
      .wq_column_slots_i           (wq_col_slots_s2),
      .flight_column_rq_picked_i   (rq_picked),
      .flight_column_wq_picked_i   (wq_picked),
      .flight_column_rq_busy_i     (rq_col_busy),
      .flight_column_wq_busy_i     (wq_col_busy),
      .flight_column_rq_fits_i     (rq_col_fits),
      .flight_column_wq_fits_i     (wq_col_fits),
      .flight_column_rd_slots_i    (rd_bypass),
      .flight_column_wr_slots_i    (wr_bypass),
      .rq_column_blocked_i         (rq_col_blocked),
      .rq_column_in_ref_i          (rq_in_ref_s2),
      .wq_column_blocked_i         (wq_col_blocked),
      .wq_column_in_ref_i          (wq_in_ref_s2),
      .column_sched_place_o        (col_place),
      .column_sched_rq_grant_o     (rq_col_grant),
      .column_sched_wq_grant_o     (wq_col_grant),
      .column_sched_from_wq_o      (col_from_wq),
      .column_sched_index_o        (col_index),
      .column_sched_bank_o         (col_bank),
      .column_sched_write_o        (col_write),
      .column_sched_start_o        (col_start),
      .column_sched_slot_o         (col_slot),
      .column_sched_in_ref_o       (col_in_ref),
      .column_sched_column_o       (col_column)
  );

  // Stage 2: refresh or ACT or PRE
  // The head gets its PRE and ACT in either mode, also while the ACTs of its
  // side are stopped. The side that the mode is about to leave gets no new
  // ACT, but its PREs still go. Merge reads stop with the reads in read mode.
  logic                   read_act_stop;
  logic                   write_act_stop;
  logic                   wq_act_stop;
  logic [QUEUE_DEPTH-1:0] rq_page_eligible_s2;
  logic [QUEUE_DEPTH-1:0] wq_page_eligible_s2;

  assign wq_act_stop = write_act_stop || (read_act_stop && !write_mode_s2);
  assign rq_page_eligible_s2 = (rq_eligible_s2 & (rq_open_s2 | {QUEUE_DEPTH{!read_act_stop}}))
                               | (rq_head_s2 & {QUEUE_DEPTH{head_read_s2 && write_mode_s2}});
  assign wq_page_eligible_s2 = (wq_eligible_s2 & (wq_open_s2 | {QUEUE_DEPTH{!wq_act_stop}}))
                               | (wq_head_s2 & {QUEUE_DEPTH{head_write_s2 || (head_merge_s2 && write_mode_s2)}});

  mch_sched_cmd_t other_next;
  logic           other_refresh;
  logic           other_act;
  logic           other_scrub;
  logic           other_main_write;
  logic           other_pair_write;
  logic           other_pair_act;
  mch_sched_cmd_t pair_pre;
  logic           pair_pre_ready;

  mch_sched_page #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_page (
      .sched_page_run_i           (run_s2),
      .queue_page_rd_cand_i       (queue_sched_rd_cand_i),
      .queue_page_wr_cand_i       (queue_sched_wr_cand_i),
      .queue_page_mrd_cand_i      (queue_sched_mrd_cand_i),
      .queue_page_rd_older_i      (queue_sched_rd_older_i),
      .queue_page_wr_older_i      (wq_older_s1),
      .rq_page_eligible_i         (rq_page_eligible_s2),
      .rq_page_ready_i            (rq_ready_s2),
      .rq_page_open_i             (rq_open_s2),
      .rq_page_hit_i              (rq_hit_s2),
      .rq_page_aged_i             (rq_aged_s2),
      .rq_page_miss_aged_i        (rq_miss_aged_s2),
      .rq_page_closed_aged_i      (rq_closed_aged_s2),
      .rq_page_conflict_aged_i    (rq_conflict_aged_s2),
      .rq_page_head_i             (rq_head_s2),
      .rq_page_bank_i             (rq_bank_s2),
      .rq_page_act_slots_i        (rq_act_slots_s2),
      .rq_page_pre_slots_i        (rq_pre_slots_s2),
      .rq_page_held_i             (rq_held_s2),
      .rq_page_in_ref_i           (rq_in_ref_s2),
      .wq_page_eligible_i         (wq_page_eligible_s2),
      .wq_page_ready_i            (wq_ready_s2),
      .wq_page_open_i             (wq_open_s2),
      .wq_page_hit_i              (wq_hit_s2),
      .wq_page_aged_i             (wq_aged_s2),
      .wq_page_miss_aged_i        (wq_miss_aged_s2),
      .wq_page_closed_aged_i      (wq_closed_aged_s2),
      .wq_page_conflict_aged_i    (wq_conflict_aged_s2),
      .wq_page_head_i             (wq_head_s2),
      .wq_page_write_i            (wq_write_s2),
      .wq_page_bank_i             (wq_bank_s2),
      .wq_page_act_slots_i        (wq_act_slots_s2),
      .wq_page_pre_slots_i        (wq_pre_slots_s2),
      .wq_page_held_i             (wq_held_s2),
      .wq_page_in_ref_i           (wq_in_ref_s2),
      .flight_page_busy_any_i     (busy_any),
      .flight_page_refresh_i      (refresh_in_flight),
      .flight_page_rq_picked_i    (rq_picked),
      .flight_page_wq_picked_i    (wq_picked),
      .flight_page_rq_busy_i      (rq_page_busy),
      .flight_page_wq_busy_i      (wq_page_busy),
      .flight_page_rq_act_fits_i  (rq_act_fits),
      .flight_page_wq_act_fits_i  (wq_act_fits),
      .flight_page_act_slots_i    (act_bypass),
      .flight_page_faw_slots_i    (faw_slots),
      .rq_page_hits_waiting_i     (rq_hits_waiting),
      .rq_page_aged_hits_waiting_i(rq_aged_hits_waiting),
      .wq_page_hits_waiting_i     (wq_hits_waiting),
      .wq_page_aged_hits_waiting_i(wq_aged_hits_waiting),
      .sched_page_head_write_i    (head_write_s2),
      .sched_page_ref_banks_i     (ref_banks),
      .sched_page_ref_i           (ref_s2),
      .sched_page_ref_close_i     (ref_close_s2),
      .sched_page_ref_slots_i     (ref_slots_s2),
      .column_page_place_i        (col_place),
      .column_page_start_i        (col_start),
      .column_page_in_ref_i       (col_in_ref),
      .page_sched_cmd_o           (other_next),
      .page_sched_refresh_o       (other_refresh),
      .page_sched_act_o           (other_act),
      .page_sched_act_scrub_o     (other_scrub),
      .page_sched_main_write_o    (other_main_write),
      .page_sched_pair_write_o    (other_pair_write),
      .page_sched_pair_act_o      (other_pair_act),
      .page_sched_pre_o           (pair_pre),
      .page_sched_pre_ready_o     (pair_pre_ready)
  );


  // Stage 2: column command out
  mch_sched_cmd_t col_next;

  mch_cmd_src_e   col_src;

  always_comb begin
    if (!col_place) begin
      col_src = SRC_NONE;
    end else if (!col_from_wq) begin
      col_src = SRC_RQ;
    end else begin
      col_src = col_write ? SRC_WQ_WR : SRC_WQ_MRD;
    end
  end

  always_comb begin
    col_next          = '0;
    col_next.valid    = col_place;
    col_next.slot     = col_slot;
    col_next.cmd.cmd  = !col_place ? CMD_NOP : (col_write ? CMD_WR : CMD_RD);
    col_next.cmd.bg   = col_bank[BANK_ID_W-1-:BG_W];
    col_next.cmd.bank = col_bank[BANK_W-1:0];
    col_next.cmd.col  = col_column;
    col_next.src      = col_src;
    col_next.index    = col_index;
    col_next.ret_slot = (col_place && !col_write) ? ret_slot : '0;
  end

  // Stage 3: rows opened for each mode
  // A bank is marked from an ACT until a column command goes once its row is
  // ready, or the bank is closed. Reads and writes each have their own
  // marks, and the ACT of a merge read counts as a read's. The mode changes
  // only once the marks of the side it leaves are clear, because the first
  // column command of the other side waits for the turnaround, and a forced
  // refresh can close the row meanwhile. The tracker sees an ACT two cycles
  // late, so a bank with a command in flight does not count as ready.
  logic       [NUM_BANKS-1:0] bank_col_ready_s3;
  logic                       write_mode_s3;
  mark_kind_t                 mark_kind_s3;
  logic       [BANK_ID_W-1:0] col_bank_s3;
  logic       [BANK_ID_W-1:0] other_bank_s3;
  logic       [NUM_BANKS-1:0] read_rows_q;
  logic       [NUM_BANKS-1:0] write_rows_q;
  logic       [NUM_BANKS-1:0] rows_opened;
  logic       [NUM_BANKS-1:0] rows_served;
  logic       [NUM_BANKS-1:0] rows_closed;
  logic       [NUM_BANKS-1:0] write_rows_unused_q;
  logic                       col_column_s3;
  logic                       read_act_s3;
  logic                       write_act_s3;
  logic                       any_write_act_s3;
  logic                       any_write_act_s4;
  logic                       read_rows_wait;
  logic                       write_rows_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_col_ready_s3 <= '0;
      write_mode_s3     <= 1'b0;
    end else if (run_s2) begin
      bank_col_ready_s3 <= bank_col_ready_s2 & ~busy_any;
      write_mode_s3     <= write_mode_s2;
    end
  end

  // Banks closed by lane 1 are found from that command's own valid and ACT
  // flops. A flop of its own for this flag would need one more gate after
  // the ACT select, the latest signal of stage 2.
  logic other_close_s3;

  assign col_column_s3 = mark_kind_s3.column;
  assign other_close_s3 = other_s3.valid && !other_kind_s3.act;
  assign read_act_s3 = mark_kind_s3.act && !mark_kind_s3.act_write;
  assign any_write_act_s3 = mark_kind_s3.act && mark_kind_s3.act_write;
  assign write_act_s3 = any_write_act_s3 && write_mode_s3;

  // WR ACTs of the last two cycles, in either mode. The lookup sees the row
  // open only from the third cycle after its ACT.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      any_write_act_s4 <= 1'b0;
    end else if (any_write_act_s4 != any_write_act_s3) begin
      any_write_act_s4 <= any_write_act_s3;
    end
  end

  logic [NUM_BANKS-1:0] col_banks_s3;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      col_banks_s3[b] = col_bank_s3 == BANK_ID_W'(b);
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic col_here;
      logic other_here;
      col_here = col_bank_s3 == BANK_ID_W'(b);
      other_here = other_bank_s3 == BANK_ID_W'(b);
      rows_opened[b] = mark_kind_s3.act && other_here;
      rows_closed[b] = closing[b] || (ref_s2.force_now && ref_banks[b])
                       || (mark_kind_s3.pre && col_here)
                       || (other_close_s3
                           && ((mark_kind_s3.one && other_here) || mark_kind_s3.all
                               || (mark_kind_s3.index
                                   && (other_bank_s3[BANK_W-1:0] == BANK_W'(b)))));
      rows_served[b] = rows_closed[b] || (col_column_s3 && (col_here || bank_col_ready_s3[b]));
    end
  end

  // Rows opened for WRs that have had no column command of their own. A
  // column command to another bank clears the mark above but not this one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_rows_unused_q <= '0;
    end else if (!sched_run) begin
      write_rows_unused_q <= '0;
    end else if ((|write_rows_unused_q) || (|rows_opened)) begin
      write_rows_unused_q <= (write_rows_unused_q & ~rows_closed
                              & ~({NUM_BANKS{col_column_s3}} & col_banks_s3))
                             | (rows_opened & {NUM_BANKS{write_act_s3}});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_rows_q  <= '0;
      write_rows_q <= '0;
    end else if (!sched_run) begin
      read_rows_q  <= '0;
      write_rows_q <= '0;
    end else if ((|read_rows_q) || (|write_rows_q) || (|rows_opened)) begin
      read_rows_q  <= (read_rows_q & ~rows_served) | (rows_opened & {NUM_BANKS{read_act_s3}});
      write_rows_q <= (write_rows_q & ~rows_served) | (rows_opened & {NUM_BANKS{write_act_s3}});
    end
  end

  // Full return slots are an exception of the refresh rule, and they must not
  // hold writes back for as long as a host holds its data channel.
  // A write mark holds only while some WR can go, so that WRs which are all
  // held cannot keep the mode. Until the lookup sees a new row, though, its
  // own WR still looks like a closed-bank WR, held if an ACT hold has just
  // started, so the WR ACTs of the last two cycles hold the mode regardless.
  assign read_rows_wait  = ((|read_rows_q) || read_act_s3) && (rq_any_ready_s2 || mrd_any_ready_s2)
                           && ret_available;
  assign write_rows_wait = ((|write_rows_q) && wr_any_go_s2) || any_write_act_s3
                           || any_write_act_s4;

  // While an aged RD at the head waits in write mode for the write marks,
  // only WRs to rows that were opened for WRs and not yet written take the
  // data bus. Every other WR would restart the turnaround that the head RD
  // then waits for.
  logic [QUEUE_DEPTH-1:0] wq_marked_s2;

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_marked
    assign wq_marked_s2[i] = bank_flag(wq_group_sel_s2[i], wq_bank_sel_s2[i], write_rows_unused_q);
  end

  assign wq_col_eligible_s2 = wq_eligible_s2
                              & (wq_marked_s2 | {QUEUE_DEPTH{!(head_read_s2 && write_mode_s2)}});

  // Stage 2: read and write mode
  // The register holds the write drain. A read or merge read at the head
  // ends it, then a side with nothing ready gives way, and last the
  // watermarks switch with hysteresis. A WR at the head only interrupts read
  // mode, so reads resume after it instead of a drain down to LOW. It does so
  // once its own column may go, and until then reads keep the data bus while
  // its PRE and ACT are placed. A drain whose ready WRs are all held is
  // suspended rather than ended, so that reads go meanwhile and the drain
  // still runs down to LOW afterwards. In the same way, while every ready
  // read is held (its ACT by a refresh, an RFM or row hammer, or its column
  // by a forced refresh) and some WR can go, writes are wanted without a
  // drain, and reads take the bus back as soon as one of them can go.
  logic read_side_ready;
  logic read_side_go;
  logic reads_held;
  logic drain_next;
  logic drain_held;
  logic drain_wanted;
  logic head_wanted;
  logic write_wanted;
  logic drain_wanted_q;
  logic write_wanted_q;

  assign read_side_ready = rq_any_ready_s2 || mrd_any_ready_s2;
  assign read_side_go    = rq_any_go_s2 || mrd_any_go_s2;

  always_comb begin
    drain_next = drain_q;
    if (head_read_s2) begin
      drain_next = 1'b0;
    end else if (!drain_q && !read_side_ready && wr_any_ready_s2) begin
      drain_next = 1'b1;
    end else if (drain_q && !wr_any_ready_s2 && !mrd_any_ready_s2 && (rd_count_s2 != '0)) begin
      drain_next = 1'b0;
    end else if (!drain_q && wr_any_ready_s2 && (wr_count_s2 >= regs_sched_cfg_i.wr_high)) begin
      drain_next = 1'b1;
    end else if (drain_q && read_side_ready && (wr_count_s2 <= regs_sched_cfg_i.wr_low)) begin
      drain_next = 1'b0;
    end
  end

  assign drain_held   = wr_any_ready_s2 && !wr_any_go_s2;
  assign reads_held   = read_side_ready && !read_side_go && wr_any_go_s2 && !head_read_s2;
  assign drain_wanted = (drain_next && !drain_held) || reads_held;
  assign head_wanted  = head_write_s2 && head_col_ready_s2;
  assign write_wanted = drain_wanted || head_wanted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_wanted_q <= 1'b0;
      write_wanted_q <= 1'b0;
    end else if (sched_run) begin
      drain_wanted_q <= drain_wanted;
      write_wanted_q <= write_wanted;
    end
  end

  // A drain starts, and write mode ends, one cycle after they are first
  // wanted and only once the marks of the side being left are clear. The
  // ACTs of that side stop from the registered want, so the cycle between
  // covers the last ACT that the stop missed, through its stage 3 term.
  // A head WR is not kept waiting while it can go and interrupts at once.
  // Write mode also stays for a head WR whose ACT is not held, because its
  // ACT may go in write mode at any time and read mode would then open its
  // row under reads, each of which restarts T_RTW. A head RD or merge read
  // waits for the write marks, also when its own column may go, because
  // read mode does not serve the rows just opened for WRs and a forced
  // refresh can close them unused. It gets its PRE and ACT meanwhile, no WR
  // takes a new ACT, and only WRs to those rows go, so the wait lasts only
  // until T_RCD and the column spacing of those rows have passed, which is
  // less than the row miss that the head's bound allows.
  always_comb begin
    if (!write_mode_s2) begin
      write_mode_next = head_wanted || (drain_wanted && drain_wanted_q && !read_rows_wait);
    end else begin
      write_mode_next = write_wanted || (!head_read_s2 && write_wanted_q)
                        || write_rows_wait
                        || (head_write_s2 && !wq_head_held_s2);
    end
  end

  // No RD ACT while a WR's row is opening for the head, or just after the
  // last WR ACT of write mode. The lookup sees the row three cycles after
  // its ACT.
  assign read_act_stop = drain_wanted_q || head_wanted || any_write_act_s3 || any_write_act_s4
                         || (head_write_s2 && head_opening_s2);
  assign write_act_stop = write_mode_s2 && (!write_wanted_q || head_read_s2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_mode_s2 <= 1'b0;
    end else if (sched_run) begin
      write_mode_s2 <= write_mode_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= 1'b0;
    end else if (place_s2 && (drain_q != drain_next)) begin
      drain_q <= drain_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_group_q <= '0;
    end else if (col_place && !sched_drop) begin
      last_group_q <= col_next.cmd.bg;
    end
  end

  // Stage 3
  // The PRE of a pair takes the column lane, which is free in that cycle.
  // Only the valid bits wait for the select. The payloads load in every cycle
  // that runs, because nothing reads the payload of an invalid command. The
  // selects run from the registered run flag, and a hold, which comes from the
  // raw alert input, clears the valid bits here instead of every candidate.
  // The kind flags come from the choices that made each command rather than
  // from its opcode, which is known only after the lane select.
  mch_sched_cmd_t lane_next;
  logic           lane_keep;
  col_kind_t      col_kind_next;
  logic           other_keep;
  other_kind_t    other_kind_next;

  assign lane_next = col_place ? col_next : pair_pre;

  // Whether the lane 1 ACT opens a row for a WR. The pair's ACT only goes
  // without a column command, and the late column select is left to the last
  // gate before the flops, because their stage 3 flags feed back into the ACT
  // picks of the next cycle.
  logic pair_or_main_write;

  assign pair_or_main_write = other_pair_act ? other_pair_write : other_main_write;

  // The lane's valid bit is built from the picks below
  logic unused_lane_valid;
  assign unused_lane_valid = lane_next.valid;
  assign lane_keep = !sched_drop;
  assign col_kind_next = '{
          read: col_place && !col_write,
          write: col_place && col_write,
          pre: !col_place && pair_pre_ready
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_s3      <= '0;
      col_kind_s3 <= '0;
    end else begin
      col_s3.valid <= (col_place || pair_pre_ready) && lane_keep;
      col_kind_s3  <= lane_keep ? col_kind_next : '0;
      if (run_s2) begin
        col_s3.slot     <= lane_next.slot;
        col_s3.cmd      <= lane_next.cmd;
        col_s3.src      <= lane_next.src;
        col_s3.index    <= lane_next.index;
        col_s3.ret_slot <= lane_next.ret_slot;
        col_s3.host     <= lane_next.host;
      end
    end
  end

  // A valid lane 1 command is a refresh command of the request in stage 2,
  // or an ACT or PRE, and the ACT flag comes with its own valid bit. The
  // other flags are registered without the valid bit, the latest signal of
  // stage 2, and get it back from other_s3 at the in-flight table's ports.
  assign other_keep = other_next.valid && !sched_drop;
  assign other_kind_next = '{
          one: !other_refresh,
          all: other_refresh && ref_s2.all_bank,
          index: other_refresh && !ref_s2.all_bank,
          act: other_act && !sched_drop,
          refresh: other_refresh && !ref_close_s2
      };

  // Entries of the column command, one-hot for the masks of the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_picked_s3 <= '0;
      wq_picked_s3 <= '0;
    end else if (run_s2 || (|rq_picked_s3) || (|wq_picked_s3)) begin
      rq_picked_s3 <= sched_drop ? '0 : rq_col_grant;
      wq_picked_s3 <= sched_drop ? '0 : wq_col_grant;
    end
  end

  logic other_scrub_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      other_s3       <= '0;
      other_kind_s3  <= '0;
      other_scrub_s3 <= 1'b0;
    end else begin
      other_s3.valid <= other_keep;
      other_kind_s3  <= other_kind_next;
      if (run_s2) begin
        other_s3.slot     <= other_next.slot;
        other_s3.cmd      <= other_next.cmd;
        other_s3.src      <= other_next.src;
        other_s3.index    <= other_next.index;
        other_s3.ret_slot <= other_next.ret_slot;
        other_s3.host     <= other_next.host;
        other_scrub_s3    <= other_scrub;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_kind_s3  <= '0;
      col_bank_s3   <= '0;
      other_bank_s3 <= '0;
    end else begin
      mark_kind_s3 <= '{
          column: lane_keep && (col_kind_next.read || col_kind_next.write),
          pre: lane_keep && col_kind_next.pre,
          act: other_kind_next.act,
          one: other_kind_next.one,
          all: other_kind_next.all,
          index: other_kind_next.index,
          act_write: col_place ? other_main_write : pair_or_main_write
      };
      if (run_s2) begin
        col_bank_s3   <= {lane_next.cmd.bg, lane_next.cmd.bank};
        other_bank_s3 <= {other_next.cmd.bg, other_next.cmd.bank};
      end
    end
  end

  assign sched_phy_cmd_o = {other_s3, col_s3};
  assign sched_phy_act_scrub_o = other_kind_s3.act && other_scrub_s3;
  assign sched_queue_issue_o = '{
          valid: col_s3.valid && (col_s3.src != SRC_NONE),
          src: col_s3.src,
          index: col_s3.index,
          ret_slot: col_s3.ret_slot
      };
  assign sched_ref_done_o = other_s3.valid
                            && (other_s3.cmd.cmd inside {CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB});

endmodule
