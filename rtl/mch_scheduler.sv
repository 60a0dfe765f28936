// Command scheduler of one subchannel in three stages. Stage 1 registers, for
// every queue entry, its bank state and the slots the tracker allows, and
// finds the entry of either queue that aged first. Stage 2 picks the oldest
// ready column command and, in parallel, a refresh or the oldest ready ACT or
// PRE, places both in the four slots, and makes up for the tracker being two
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

    input mch_sched_cand_t [QUEUE_DEPTH-1:0]                  queue_sched_rd_cand_i,
    input logic            [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] queue_sched_rd_older_i,
    input mch_sched_cand_t [QUEUE_DEPTH-1:0]                  queue_sched_wr_cand_i,
    input mch_sched_cand_t [QUEUE_DEPTH-1:0]                  queue_sched_mrd_cand_i,
    input logic            [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] queue_sched_wr_older_i,
    input logic            [       QIDX_W:0]                  queue_sched_rd_count_i,
    input logic            [       QIDX_W:0]                  queue_sched_wr_count_i,

    input logic [RET_SLOTS-1:0] rdp_sched_ret_free_i,

    input  mch_ref_req_t ref_sched_req_i,
    output logic         sched_ref_done_o,

    output mch_col_issue_t       sched_queue_issue_o,
    output mch_sched_cmd_t [1:0] sched_phy_cmd_o
);

  localparam int GROUPS = 1 << BG_W;
  localparam int SLOTS = SLOTS_PER_CYCLE;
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

  // Slots left to the other command for each place of the column command:
  // none, or starting at slot 0, 1 or 2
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

  function automatic logic [NUM_BANKS-1:0] refresh_banks(logic valid, logic all_bank,
                                                         logic [BANK_W-1:0] bank);
    logic [NUM_BANKS-1:0] banks;
    for (int b = 0; b < NUM_BANKS; b++) begin
      banks[b] = all_bank || (BANK_W'(b) == bank);
    end
    return valid ? banks : '0;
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

  // Tracker
  mch_sched_cmd_t                            col_s3;
  mch_sched_cmd_t                            other_s3;

  logic           [NUM_BANKS-1:0]            track_open;
  logic           [NUM_BANKS-1:0][ROW_W-1:0] track_row;
  slots_t         [NUM_BANKS-1:0]            track_act_slots;
  slots_t         [NUM_BANKS-1:0]            track_pre_slots;
  slots_t         [NUM_BANKS-1:0]            track_col_slots;
  slots_t         [   GROUPS-1:0]            track_rd_slots;
  slots_t         [   GROUPS-1:0]            track_wr_slots;
  slots_t         [   GROUPS-1:0]            track_act_group_slots;
  slots_t         [          2:0]            track_faw_slots;
  slots_t                                    track_refsb_slots;
  slots_t                                    track_unused_mrw_slots;
  slots_t                                    track_any_slots;

  mch_bank_tracker u_tracker (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .regs_track_timing_i          (regs_sched_timing_i),
      .phy_track_init_done_i        (phy_sched_init_done_i),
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

  // Stage 1: aging order across the queues
  // Entries age in the order they came in, and each queue's older matrix
  // orders its own. For each pair of a read and a write entry we keep a bit
  // that says the read aged in an earlier cycle. It follows the aged flags
  // until both are set and then holds. Aging in the same cycle counts as the
  // write first.
  logic [QUEUE_DEPTH-1:0]                  rq_aged_q;
  logic [QUEUE_DEPTH-1:0]                  wq_aged_q;
  logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] rq_aged_first_q;
  logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] rq_aged_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_aged_q <= '0;
      wq_aged_q <= '0;
    end else begin
      if (rq_aged_q != rq_aged_s1) begin
        rq_aged_q <= rq_aged_s1;
      end
      if (wq_aged_q != wq_aged_s1) begin
        wq_aged_q <= wq_aged_s1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_aged_first_q <= '0;
    end else begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        for (int j = 0; j < QUEUE_DEPTH; j++) begin
          if (!(rq_aged_q[i] && wq_aged_q[j])) begin
            rq_aged_first_q[i][j] <= rq_aged_q[i];
          end
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      rq_aged_first[i] = {QUEUE_DEPTH{rq_aged_q[i]}} & (~wq_aged_q | rq_aged_first_q[i]);
    end
  end

  // Stage 1: oldest aged entry
  // The head is the oldest aged ready entry of its queue that also aged
  // before every aged ready entry of the other queue. A merge read at the
  // head is served in read mode like a host read, since in write mode every
  // WR would restart its write-to-read turnaround.
  logic [QUEUE_DEPTH-1:0] rq_aged_ready_s1;
  logic [QUEUE_DEPTH-1:0] wq_aged_ready_s1;
  logic [QUEUE_DEPTH-1:0] rq_head_s1;
  logic [QUEUE_DEPTH-1:0] wq_head_s1;
  logic                   head_merge_s1;
  logic                   head_read_s1;
  logic                   head_write_s1;

  assign rq_aged_ready_s1 = rq_ready_s1 & rq_aged_s1;
  assign wq_aged_ready_s1 = wq_ready_s1 & wq_aged_s1;

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      rq_head_s1[i] = rq_aged_ready_s1[i]
                      && !(|(queue_sched_rd_older_i[i] & rq_aged_ready_s1))
                      && (&(rq_aged_first[i] | ~wq_aged_ready_s1));
    end
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      logic [QUEUE_DEPTH-1:0] reads_first;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        reads_first[i] = rq_aged_first[i][j];
      end
      wq_head_s1[j] = wq_aged_ready_s1[j]
                      && !(|(queue_sched_wr_older_i[j] & wq_aged_ready_s1))
                      && !(|(reads_first & rq_aged_ready_s1));
    end
  end

  assign head_merge_s1 = |(wq_head_s1 & ~wq_write_s1);
  assign head_read_s1  = (|rq_head_s1) || head_merge_s1;
  assign head_write_s1 = !head_read_s1 && (|(wq_head_s1 & wq_write_s1));

  // Stage 1: entries of the next cycle's mode
  // The next mode comes from stage 2 registers alone, so it is known early
  // in the cycle and the lookups can filter on it. Merge reads keep a write
  // drain going when no WR can issue.
  logic                   run_s2;
  logic                   drain_q;
  logic                   write_mode_next;
  logic                   write_mode_s1;
  logic                   mrd_in_write_mode_s1;
  logic [QUEUE_DEPTH-1:0] rq_eligible_s1;
  logic [QUEUE_DEPTH-1:0] wq_eligible_s1;

  assign write_mode_s1 = run_s2 ? write_mode_next : drain_q;
  assign mrd_in_write_mode_s1 = !(|(wq_ready_s1 & wq_write_s1));
  assign rq_eligible_s1 = {QUEUE_DEPTH{!write_mode_s1}};
  assign wq_eligible_s1 = write_mode_s1 ? (wq_write_s1 | {QUEUE_DEPTH{mrd_in_write_mode_s1}})
                                        : ~wq_write_s1;

  // Stage 1: lookups
  logic   [       BG_W-1:0]                last_group_q;

  logic   [QUEUE_DEPTH-1:0]                rq_ready_s2;
  logic   [QUEUE_DEPTH-1:0]                rq_unused_write_s2;
  logic   [QUEUE_DEPTH-1:0]                rq_aged_s2;
  logic   [QUEUE_DEPTH-1:0]                rq_new_group_s2;
  logic   [QUEUE_DEPTH-1:0][BANK_ID_W-1:0] rq_bank_s2;
  logic   [QUEUE_DEPTH-1:0]                rq_open_s2;
  logic   [QUEUE_DEPTH-1:0]                rq_hit_s2;
  slots_t [QUEUE_DEPTH-1:0]                rq_col_slots_s2;
  slots_t [QUEUE_DEPTH-1:0]                rq_act_slots_s2;
  slots_t [QUEUE_DEPTH-1:0]                rq_pre_slots_s2;
  logic   [QUEUE_DEPTH-1:0]                rq_eligible_s2;
  logic   [QUEUE_DEPTH-1:0]                rq_head_s2;
  logic   [  NUM_BANKS-1:0]                rq_hits_s2;
  logic   [  NUM_BANKS-1:0]                rq_aged_hits_s2;
  logic   [  NUM_BANKS-1:0]                rq_aged_conflicts_s2;
  logic   [  NUM_BANKS-1:0]                rq_head_conflict_s2;
  logic                                    rq_any_ready_s2;
  logic                                    rq_unused_write_ready_s2;

  logic   [QUEUE_DEPTH-1:0]                wq_ready_s2;
  logic   [QUEUE_DEPTH-1:0]                wq_write_s2;
  logic   [QUEUE_DEPTH-1:0]                wq_aged_s2;
  logic   [QUEUE_DEPTH-1:0]                wq_new_group_s2;
  logic   [QUEUE_DEPTH-1:0][BANK_ID_W-1:0] wq_bank_s2;
  logic   [QUEUE_DEPTH-1:0]                wq_open_s2;
  logic   [QUEUE_DEPTH-1:0]                wq_hit_s2;
  slots_t [QUEUE_DEPTH-1:0]                wq_col_slots_s2;
  slots_t [QUEUE_DEPTH-1:0]                wq_act_slots_s2;
  slots_t [QUEUE_DEPTH-1:0]                wq_pre_slots_s2;
  logic   [QUEUE_DEPTH-1:0]                wq_eligible_s2;
  logic   [QUEUE_DEPTH-1:0]                wq_head_s2;
  logic   [  NUM_BANKS-1:0]                wq_hits_s2;
  logic   [  NUM_BANKS-1:0]                wq_aged_hits_s2;
  logic   [  NUM_BANKS-1:0]                wq_aged_conflicts_s2;
  logic   [  NUM_BANKS-1:0]                wq_head_conflict_s2;
  logic                                    mrd_any_ready_s2;
  logic                                    wr_any_ready_s2;

  mch_sched_lookup #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_rq_lookup (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .sched_lookup_enable_i         (phy_sched_init_done_i),
      .queue_lookup_ready_i          (rq_ready_s1),
      .queue_lookup_write_i          ('0),
      .queue_lookup_aged_i           (rq_aged_s1),
      .queue_lookup_dram_i           (rq_dram_s1),
      .sched_lookup_eligible_i       (rq_eligible_s1),
      .sched_lookup_head_i           (rq_head_s1),
      .sched_lookup_last_group_i     (last_group_q),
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
      .lookup_sched_new_group_o      (rq_new_group_s2),
      .lookup_sched_bank_o           (rq_bank_s2),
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
      .lookup_sched_read_ready_o     (rq_any_ready_s2),
      .lookup_sched_write_ready_o    (rq_unused_write_ready_s2)
  );

  mch_sched_lookup #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_wq_lookup (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .sched_lookup_enable_i         (phy_sched_init_done_i),
      .queue_lookup_ready_i          (wq_ready_s1),
      .queue_lookup_write_i          (wq_write_s1),
      .queue_lookup_aged_i           (wq_aged_s1),
      .queue_lookup_dram_i           (wq_dram_s1),
      .sched_lookup_eligible_i       (wq_eligible_s1),
      .sched_lookup_head_i           (wq_head_s1),
      .sched_lookup_last_group_i     (last_group_q),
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
      .lookup_sched_new_group_o      (wq_new_group_s2),
      .lookup_sched_bank_o           (wq_bank_s2),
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
      .lookup_sched_read_ready_o     (mrd_any_ready_s2),
      .lookup_sched_write_ready_o    (wr_any_ready_s2)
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

  always_comb begin
    ref_close_slots_s1   = track_any_slots;
    ref_refresh_slots_s1 = track_any_slots & (ref_sched_req_i.all_bank ? '1 : track_refsb_slots);
    for (int b = 0; b < NUM_BANKS; b++) begin
      ref_close_slots_s1 &= track_pre_slots[b] | {SLOTS{!(ref_banks_s1[b] && track_open[b])}};
      ref_refresh_slots_s1 &= track_act_slots[b] | {SLOTS{!ref_banks_s1[b]}};
    end
  end

  // Stage 2 registers of our own
  mch_ref_req_t                 ref_s2;
  logic                         ref_close_s2;
  slots_t                       ref_slots_s2;
  logic         [RET_SLOTS-1:0] ret_free_s2;
  slots_t       [          2:0] faw_slots_s2;
  logic         [     QIDX_W:0] rd_count_s2;
  logic         [     QIDX_W:0] wr_count_s2;
  logic                         head_merge_s2;
  logic                         head_read_s2;
  logic                         head_write_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_s2 <= 1'b0;
    end else if (run_s2 != phy_sched_init_done_i) begin
      run_s2 <= phy_sched_init_done_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_s2        <= '0;
      ref_close_s2  <= 1'b0;
      ref_slots_s2  <= '0;
      ret_free_s2   <= '0;
      faw_slots_s2  <= '0;
      rd_count_s2   <= '0;
      wr_count_s2   <= '0;
      head_merge_s2 <= 1'b0;
      head_read_s2  <= 1'b0;
      head_write_s2 <= 1'b0;
    end else if (phy_sched_init_done_i) begin
      ref_s2        <= ref_sched_req_i;
      ref_close_s2  <= ref_close_s1;
      ref_slots_s2  <= ref_close_s1 ? ref_close_slots_s1 : ref_refresh_slots_s1;
      ret_free_s2   <= rdp_sched_ret_free_i;
      faw_slots_s2  <= track_faw_slots;
      rd_count_s2   <= queue_sched_rd_count_i;
      wr_count_s2   <= queue_sched_wr_count_i;
      head_merge_s2 <= head_merge_s1;
      head_read_s2  <= head_read_s1;
      head_write_s2 <= head_write_s1;
    end
  end

  logic unused_config;
  assign unused_config = ^{regs_sched_cfg_i.age_cap, rq_unused_write_s2, rq_unused_write_ready_s2,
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
      .clk                        (clk),
      .rst_n                      (rst_n),
      .regs_flight_timing_i       (regs_sched_timing_i),
      .sched_flight_col_i         (col_s3),
      .sched_flight_other_i       (other_s3),
      .sched_flight_faw_slots_i   (faw_slots_s2),
      .sched_flight_rq_bank_i     (rq_bank_s2),
      .sched_flight_wq_bank_i     (wq_bank_s2),
      .sched_flight_wq_write_i    (wq_write_s2),
      .flight_sched_busy_any_o    (busy_any),
      .flight_sched_rq_col_busy_o (rq_col_busy),
      .flight_sched_rq_page_busy_o(rq_page_busy),
      .flight_sched_wq_col_busy_o (wq_col_busy),
      .flight_sched_wq_page_busy_o(wq_page_busy),
      .flight_sched_refresh_o     (refresh_in_flight),
      .flight_sched_rq_picked_o   (rq_picked),
      .flight_sched_wq_picked_o   (wq_picked),
      .flight_sched_ret_named_o   (ret_named),
      .flight_sched_rq_col_fits_o (rq_col_fits),
      .flight_sched_wq_col_fits_o (wq_col_fits),
      .flight_sched_rq_act_fits_o (rq_act_fits),
      .flight_sched_wq_act_fits_o (wq_act_fits),
      .flight_sched_rd_slots_o    (rd_bypass),
      .flight_sched_wr_slots_o    (wr_bypass),
      .flight_sched_act_slots_o   (act_bypass),
      .flight_sched_faw_slots_o   (faw_slots)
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
  logic [NUM_BANKS-1:0] ref_banks;
  logic [NUM_BANKS-1:0] hits_waiting;
  logic [NUM_BANKS-1:0] aged_hits_waiting;
  logic [NUM_BANKS-1:0] aged_conflicts;
  logic [NUM_BANKS-1:0] aged_closing;
  logic [NUM_BANKS-1:0] head_closing;
  logic [NUM_BANKS-1:0] col_blocked;
  logic [NUM_BANKS-1:0] page_blocked;

  assign ref_banks = refresh_banks(ref_s2.valid, ref_s2.all_bank, ref_s2.bank);
  assign hits_waiting = rq_hits_s2 | wq_hits_s2;
  assign aged_hits_waiting = rq_aged_hits_s2 | wq_aged_hits_s2;
  assign aged_conflicts = rq_aged_conflicts_s2 | wq_aged_conflicts_s2;

  // Aged hits go before aged conflicts. Otherwise two aged entries to
  // different rows of one bank keep closing each other's row. The head is
  // the exception, and its bank is closed even with aged hits waiting, which
  // bounds its wait by one row miss.
  assign aged_closing = aged_conflicts & ~aged_hits_waiting;
  assign head_closing = rq_head_conflict_s2 | wq_head_conflict_s2;

  // A forced refresh and an aged conflict both stop column commands to the
  // banks they must close. Each RD restarts tRTP, so a stream of row hits
  // would otherwise hold the PRE off for good.
  assign col_blocked = (ref_s2.force_now ? ref_banks : '0) | aged_closing | head_closing;
  assign page_blocked = ref_banks;

  // Stage 2: column candidates
  // Slot masks only ever allow a tail of the slots, so a two-slot command
  // fits when slot 2 is allowed. Each entry's earliest slot is found beside
  // the pick, and only a one-hot select follows it.
  logic   [QUEUE_DEPTH-1:0] rq_col_candidate;
  logic   [QUEUE_DEPTH-1:0] wq_col_candidate;
  slots_t [QUEUE_DEPTH-1:0] rq_col_first;
  slots_t [QUEUE_DEPTH-1:0] wq_col_first;

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      slots_t rq_slots;
      slots_t wq_slots;
      rq_slots = rq_col_slots_s2[i] & TWO_SLOT_STARTS & rd_bypass[rq_bank_s2[i][BANK_ID_W-1-:BG_W]];
      wq_slots = wq_col_slots_s2[i] & TWO_SLOT_STARTS
                 & (wq_write_s2[i] ? wr_bypass[wq_bank_s2[i][BANK_ID_W-1-:BG_W]]
                                   : rd_bypass[wq_bank_s2[i][BANK_ID_W-1-:BG_W]]);
      rq_col_first[i] = rq_slots & ~(rq_slots << 1);
      wq_col_first[i] = wq_slots & ~(wq_slots << 1);
      rq_col_candidate[i] = run_s2 && rq_eligible_s2[i] && rq_ready_s2[i] && rq_hit_s2[i]
          && !rq_picked[i] && !rq_col_busy[i] && !col_blocked[rq_bank_s2[i]] && ret_available
          && rq_col_slots_s2[i][LAST_TWO_SLOT_START] && rq_col_fits[i];
      wq_col_candidate[i] = run_s2 && wq_eligible_s2[i] && wq_ready_s2[i] && wq_hit_s2[i]
          && !wq_picked[i] && !wq_col_busy[i] && !col_blocked[wq_bank_s2[i]]
          && (wq_write_s2[i] || ret_available) && wq_col_slots_s2[i][LAST_TWO_SLOT_START]
          && wq_col_fits[i];
    end
  end

  // While a merge read is at the head, aged host reads lose their class so
  // that ties between the queues go to the merge read.
  logic [QUEUE_DEPTH-1:0] rq_pick_aged;

  assign rq_pick_aged = rq_aged_s2 & {QUEUE_DEPTH{!head_merge_s2}};

  logic [QUEUE_DEPTH-1:0] rq_col_grant;
  logic                   rq_col_valid;
  logic [            1:0] rq_col_class;
  logic [QUEUE_DEPTH-1:0] wq_col_grant;
  logic                   wq_col_valid;
  logic [            1:0] wq_col_class;

  mch_sched_pick #(
      .N(QUEUE_DEPTH)
  ) u_rq_col_pick (
      .candidate_i  (rq_col_candidate),
      .aged_i       (rq_pick_aged),
      .preferred_i  (rq_new_group_s2),
      .older_i      (queue_sched_rd_older_i),
      .grant_o      (rq_col_grant),
      .grant_valid_o(rq_col_valid),
      .grant_class_o(rq_col_class)
  );

  mch_sched_pick #(
      .N(QUEUE_DEPTH)
  ) u_wq_col_pick (
      .candidate_i  (wq_col_candidate),
      .aged_i       (wq_aged_s2),
      .preferred_i  (wq_new_group_s2),
      .older_i      (queue_sched_wr_older_i),
      .grant_o      (wq_col_grant),
      .grant_valid_o(wq_col_valid),
      .grant_class_o(wq_col_class)
  );

  // Stage 2: column command
  // Read mode can offer both a host read and a merge read. The higher class
  // wins and a tie goes to the host read.
  logic                    col_from_wq;
  logic                    col_place;
  logic   [    QIDX_W-1:0] col_index;
  logic   [ BANK_ID_W-1:0] col_bank;
  logic                    col_write;
  slots_t                  col_start;
  logic                    col_in_ref;
  logic   [SLOT_IDX_W-1:0] col_slot;
  logic   [     COL_W-1:0] col_column;

  assign col_from_wq = wq_col_valid && (!rq_col_valid || (wq_col_class > rq_col_class));
  assign col_place   = rq_col_valid || wq_col_valid;

  // Each queue's winner is read out with its own grant, the queue is chosen last
  logic   [BANK_ID_W-1:0] rq_col_bank;
  logic   [BANK_ID_W-1:0] wq_col_bank;
  slots_t                 rq_col_start;
  slots_t                 wq_col_start;
  logic                   wq_col_write;
  logic                   rq_col_in_ref;
  logic                   wq_col_in_ref;
  logic   [    COL_W-1:0] rq_col_column;
  logic   [    COL_W-1:0] wq_col_column;

  always_comb begin
    rq_col_bank   = '0;
    wq_col_bank   = '0;
    rq_col_start  = '0;
    wq_col_start  = '0;
    wq_col_write  = 1'b0;
    rq_col_in_ref = 1'b0;
    wq_col_in_ref = 1'b0;
    rq_col_column = '0;
    wq_col_column = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      rq_col_bank |= {BANK_ID_W{rq_col_grant[i]}} & rq_bank_s2[i];
      wq_col_bank |= {BANK_ID_W{wq_col_grant[i]}} & wq_bank_s2[i];
      rq_col_start |= {SLOTS{rq_col_grant[i]}} & rq_col_first[i];
      wq_col_start |= {SLOTS{wq_col_grant[i]}} & wq_col_first[i];
      rq_col_in_ref |= rq_col_grant[i] && ref_banks[rq_bank_s2[i]];
      wq_col_in_ref |= wq_col_grant[i] && ref_banks[wq_bank_s2[i]];
      wq_col_write |= wq_col_grant[i] && wq_write_s2[i];
      // Address fields of a ready entry hold until its issue, so the live
      // candidate is read here instead of a registered copy.
      rq_col_column |= {COL_W{rq_col_grant[i]}} & queue_sched_rd_cand_i[i].dram.col;
      wq_col_column |= {COL_W{wq_col_grant[i]}} & (wq_write_s2[i] ?
          queue_sched_wr_cand_i[i].dram.col : queue_sched_mrd_cand_i[i].dram.col);
    end
  end

  assign col_index  = col_from_wq ? index_of(wq_col_grant) : index_of(rq_col_grant);
  assign col_bank   = col_from_wq ? wq_col_bank : rq_col_bank;
  assign col_write  = col_from_wq && wq_col_write;
  assign col_start  = col_from_wq ? wq_col_start : rq_col_start;
  assign col_in_ref = col_from_wq ? wq_col_in_ref : rq_col_in_ref;
  assign col_column = col_from_wq ? wq_col_column : rq_col_column;

  assign col_slot   = first_slot(col_start);

  // Stage 2: ACT and PRE candidates
  // A row conflict is closed only once no hit to its bank is waiting, or no
  // aged hit if the conflicting entry is aged, or at once for the head.
  logic [QUEUE_DEPTH-1:0] rq_page_candidate;
  logic [QUEUE_DEPTH-1:0] wq_page_candidate;

  fit_t [QUEUE_DEPTH-1:0] rq_page_fit;
  fit_t [QUEUE_DEPTH-1:0] wq_page_fit;
  logic act_allowed;

  assign act_allowed = !refresh_in_flight && faw_slots[LAST_TWO_SLOT_START];

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      logic [BANK_ID_W-1:0] rq_bank;
      logic [BANK_ID_W-1:0] wq_bank;
      logic rq_act;
      logic rq_pre;
      logic wq_act;
      logic wq_pre;
      rq_bank = rq_bank_s2[i];
      wq_bank = wq_bank_s2[i];

      rq_act = !rq_open_s2[i] && act_allowed && rq_act_slots_s2[i][LAST_TWO_SLOT_START]
               && rq_act_fits[i];
      rq_pre = rq_open_s2[i] && !rq_hit_s2[i] && rq_pre_slots_s2[i][LAST_SLOT]
               && (!hits_waiting[rq_bank] || (rq_aged_s2[i] && !aged_hits_waiting[rq_bank])
                   || rq_head_s2[i]);
      rq_page_candidate[i] = run_s2 && rq_eligible_s2[i] && rq_ready_s2[i] && !rq_picked[i]
                             && !rq_page_busy[i] && !page_blocked[rq_bank] && (rq_act || rq_pre);
      rq_page_fit[i] = fit_around(
        rq_open_s2[i] ? rq_pre_slots_s2[i] : rq_act_slots_s2[i]
          & act_bypass[rq_bank[BANK_ID_W-1-:BG_W]] & faw_slots & TWO_SLOT_STARTS,
        !rq_open_s2[i]
      );

      wq_act = !wq_open_s2[i] && act_allowed && wq_act_slots_s2[i][LAST_TWO_SLOT_START]
               && wq_act_fits[i];
      wq_pre = wq_open_s2[i] && !wq_hit_s2[i] && wq_pre_slots_s2[i][LAST_SLOT]
               && (!hits_waiting[wq_bank] || (wq_aged_s2[i] && !aged_hits_waiting[wq_bank])
                   || wq_head_s2[i]);
      wq_page_candidate[i] = run_s2 && wq_eligible_s2[i] && wq_ready_s2[i] && !wq_picked[i]
                             && !wq_page_busy[i] && !page_blocked[wq_bank] && (wq_act || wq_pre);
      wq_page_fit[i] = fit_around(
        wq_open_s2[i] ? wq_pre_slots_s2[i] : wq_act_slots_s2[i]
          & act_bypass[wq_bank[BANK_ID_W-1-:BG_W]] & faw_slots & TWO_SLOT_STARTS,
        !wq_open_s2[i]
      );
    end
  end

  logic [QUEUE_DEPTH-1:0] rq_page_grant;
  logic                   rq_page_valid;
  logic [            1:0] rq_page_class;
  logic [QUEUE_DEPTH-1:0] wq_page_grant;
  logic                   wq_page_valid;
  logic [            1:0] wq_page_class;

  // An ACT goes before a PRE of the same class. When nearly every access
  // misses, the ACT rate bounds the bandwidth, and PREs fit into the cycles
  // that tRRD leaves free.
  mch_sched_pick #(
      .N(QUEUE_DEPTH)
  ) u_rq_page_pick (
      .candidate_i  (rq_page_candidate),
      .aged_i       (rq_pick_aged),
      .preferred_i  (~rq_open_s2),
      .older_i      (queue_sched_rd_older_i),
      .grant_o      (rq_page_grant),
      .grant_valid_o(rq_page_valid),
      .grant_class_o(rq_page_class)
  );

  mch_sched_pick #(
      .N(QUEUE_DEPTH)
  ) u_wq_page_pick (
      .candidate_i  (wq_page_candidate),
      .aged_i       (wq_aged_s2),
      .preferred_i  (~wq_open_s2),
      .older_i      (queue_sched_wr_older_i),
      .grant_o      (wq_page_grant),
      .grant_valid_o(wq_page_valid),
      .grant_class_o(wq_page_class)
  );

  logic                 page_from_wq;
  logic                 page_place;
  logic [BANK_ID_W-1:0] page_bank;
  logic                 page_open;
  fit_t                 page_fit;
  logic [    ROW_W-1:0] page_row;

  assign page_from_wq = wq_page_valid && (!rq_page_valid || (wq_page_class > rq_page_class));
  assign page_place   = rq_page_valid || wq_page_valid;

  logic [BANK_ID_W-1:0] rq_page_bank;
  logic [BANK_ID_W-1:0] wq_page_bank;
  logic                 rq_page_open;
  logic                 wq_page_open;
  fit_t                 rq_page_fit_won;
  fit_t                 wq_page_fit_won;
  logic [    ROW_W-1:0] rq_page_row;
  logic [    ROW_W-1:0] wq_page_row;

  always_comb begin
    rq_page_bank = '0;
    wq_page_bank = '0;
    rq_page_open = 1'b0;
    wq_page_open = 1'b0;
    rq_page_fit_won = '0;
    wq_page_fit_won = '0;
    rq_page_row = '0;
    wq_page_row = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      rq_page_bank |= {BANK_ID_W{rq_page_grant[i]}} & rq_bank_s2[i];
      wq_page_bank |= {BANK_ID_W{wq_page_grant[i]}} & wq_bank_s2[i];
      rq_page_open |= rq_page_grant[i] && rq_open_s2[i];
      wq_page_open |= wq_page_grant[i] && wq_open_s2[i];
      rq_page_fit_won |= {SLOTS * SLOTS{rq_page_grant[i]}} & rq_page_fit[i];
      wq_page_fit_won |= {SLOTS * SLOTS{wq_page_grant[i]}} & wq_page_fit[i];
      rq_page_row |= {ROW_W{rq_page_grant[i]}} & queue_sched_rd_cand_i[i].dram.row;
      wq_page_row |= {ROW_W{wq_page_grant[i]}} & (wq_write_s2[i] ?
          queue_sched_wr_cand_i[i].dram.row : queue_sched_mrd_cand_i[i].dram.row);
    end
  end

  assign page_bank = page_from_wq ? wq_page_bank : rq_page_bank;
  assign page_open = page_from_wq ? wq_page_open : rq_page_open;
  assign page_fit  = page_from_wq ? wq_page_fit_won : rq_page_fit_won;
  assign page_row  = page_from_wq ? wq_page_row : rq_page_row;


  // Stage 2: refresh
  logic     ref_place;
  mch_cmd_e ref_cmd;

  assign ref_place = run_s2 && ref_s2.valid && !refresh_in_flight && !(|(ref_banks & busy_any))
                     && (|ref_slots_s2);

  always_comb begin
    if (ref_close_s2) begin
      ref_cmd = ref_s2.all_bank ? CMD_PREAB : CMD_PRESB;
    end else begin
      ref_cmd = ref_s2.all_bank ? CMD_REFAB : CMD_REFSB;
    end
  end

  // Stage 2: other command
  // It goes in the earliest slot that it may use and the column command does
  // not. Only a PREAB or PRESB can meet the column command's bank, and is then
  // dropped: an ACT needs a closed bank, and a row conflict is closed only when
  // no hit to its bank waits or the bank is held for an aged conflict.
  mch_sched_cmd_t other_next;
  logic           other_place;
  fit_t           other_fits;
  slots_t         other_fit;
  logic           other_hits_col;

  assign other_place = ref_place || page_place;
  assign other_fits  = ref_place ? fit_around(ref_slots_s2, 1'b0) : page_fit;

  always_comb begin
    other_fit = col_place ? '0 : other_fits[0];
    for (int c = 0; c < SLOTS - 1; c++) begin
      other_fit |= col_start[c] ? other_fits[c+1] : '0;
    end
  end
  assign other_hits_col = ref_place && ref_close_s2 && col_place && col_in_ref;

  always_comb begin
    other_next         = '0;
    other_next.valid   = other_place && (|other_fit) && !other_hits_col;
    other_next.src     = SRC_NONE;
    other_next.slot    = first_slot(other_fit);
    other_next.cmd.cmd = CMD_NOP;
    if (ref_place) begin
      other_next.cmd.cmd  = ref_cmd;
      other_next.cmd.bank = ref_s2.all_bank ? '0 : ref_s2.bank;
    end else if (page_place) begin
      other_next.cmd.cmd  = page_open ? CMD_PRE : CMD_ACT;
      other_next.cmd.bg   = page_bank[BANK_ID_W-1-:BG_W];
      other_next.cmd.bank = page_bank[BANK_W-1:0];
      other_next.cmd.row  = page_open ? '0 : page_row;
    end
  end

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

  // Stage 2: read and write mode
  // The register holds the write drain. A read or merge read at the head
  // ends it, then a side with nothing ready gives way, and last the
  // watermarks switch with hysteresis. A WR at the head only interrupts read
  // mode, so reads resume after it instead of a drain down to LOW.
  logic read_side_ready;
  logic drain_next;

  assign read_side_ready = rq_any_ready_s2 || mrd_any_ready_s2;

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

  assign write_mode_next = drain_next || head_write_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= 1'b0;
    end else if (run_s2 && (drain_q != drain_next)) begin
      drain_q <= drain_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_group_q <= '0;
    end else if (col_place) begin
      last_group_q <= col_next.cmd.bg;
    end
  end

  // Stage 3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_s3 <= '0;
    end else if (col_next.valid || col_s3.valid) begin
      col_s3 <= col_next;
    end
  end

  // The payload loads from the pick alone and the valid bit takes the slot
  // checks, which keeps the fit logic off the payload flops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      other_s3 <= '0;
    end else begin
      if (other_next.valid || other_s3.valid) begin
        other_s3.valid <= other_next.valid;
      end
      if (other_place) begin
        other_s3.slot     <= other_next.slot;
        other_s3.cmd      <= other_next.cmd;
        other_s3.src      <= other_next.src;
        other_s3.index    <= other_next.index;
        other_s3.ret_slot <= other_next.ret_slot;
      end
    end
  end

  assign sched_phy_cmd_o = {other_s3, col_s3};
  assign sched_queue_issue_o = '{
          valid: col_s3.valid,
          src: col_s3.src,
          index: col_s3.index,
          ret_slot: col_s3.ret_slot
      };
  assign sched_ref_done_o = other_s3.valid && (other_s3.cmd.cmd inside {CMD_REFAB, CMD_REFSB});

endmodule
