// Row-hammer tracker of one subchannel. Each bank's space-saving table is one
// RAM word, read at the issue of an ACT report, updated in one cycle, and
// written back two cycles later, with bypasses so one bank can be updated in
// every cycle. Rows whose count has risen by the limit
// since they entered or since their last RFM go into a four-entry hot table
// that holds them, asks for their RFM and logs them. A placed RFM releases the
// hot rows of its banks through the same pipeline, in cycles without an ACT.
module mch_rh_tracker
  import mch_pkg::*;
#(
    parameter int RH_ENTRIES = 16
) (
    input logic clk,
    input logic rst_n,

    input mch_rh_cfg_t     regs_rh_cfg_i,
    input mch_act_report_t phy_rh_act_i,
    input logic            tick_rh_refresh_i,
    input mch_rfm_t        ref_rh_rfm_i,

    output mch_hot_rows_t rh_sched_hot_o,
    output logic          rh_sched_hot_full_o,
    output mch_rfm_t      rh_ref_rfm_req_o,
    output mch_event_t    rh_log_event_o,
    output logic          rh_regs_hot_o
);

  localparam logic [RH_COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [RH_COUNT_W-1:0] COUNT_ONE = RH_COUNT_W'(1);

  typedef struct packed {
    logic [ROW_W-1:0]      row;
    logic [RH_COUNT_W-1:0] count;
    logic [RH_COUNT_W-1:0] ref_count;
  } table_entry_t;

  typedef table_entry_t [RH_ENTRIES-1:0] table_word_t;

  localparam int WORD_W = $bits(table_word_t);

  // Banks covered by the RFM reported in this cycle
  logic [NUM_BANKS-1:0] rfm_bank;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_rfm_bank
    assign rfm_bank[b] = ref_rh_rfm_i.valid
                         && (ref_rh_rfm_i.all_bank || (ref_rh_rfm_i.bank == BANK_W'(b)));
  end

  // Pipeline and table state
  mch_rh_op_t                           update_op_q;
  mch_rh_op_t                           write_op_q;
  table_word_t                          write_word_q;
  logic           [      NUM_BANKS-1:0] empty_q;
  mch_hot_entry_t [    RH_HOT_ROWS-1:0] hot_q;
  mch_hot_wait_t                        waiting_q;

  // Clear
  logic           [     RH_CLEAR_W-1:0] tick_count_q;
  logic           [       RH_CLEAR_W:0] tick_count_next;
  logic                                 clear_now;
  logic                                 clear_q;
  logic           [RH_GENERATION_W-1:0] generation_q;

  assign tick_count_next = {1'b0, tick_count_q} + (RH_CLEAR_W + 1)'(1);
  assign clear_now = tick_rh_refresh_i && (regs_rh_cfg_i.clear_period != '0)
                     && (tick_count_next >= {1'b0, regs_rh_cfg_i.clear_period});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count_q <= '0;
    end else if (tick_rh_refresh_i) begin
      if ((regs_rh_cfg_i.clear_period == '0) || clear_now) begin
        tick_count_q <= '0;
      end else begin
        tick_count_q <= RH_CLEAR_W'(tick_count_next);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      generation_q <= '0;
    end else if (clear_now) begin
      generation_q <= generation_q + RH_GENERATION_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else if (clear_now || clear_q) begin
      clear_q <= clear_now;
    end
  end

  // Issue stage: an ACT report, else the lowest released hot row
  mch_rh_op_t                   issue_op;
  logic                         act_take;
  logic       [RH_HOT_ROWS-1:0] release_ready;
  logic       [RH_HOT_ROWS-1:0] release_pick;
  logic       [RH_HOT_ROWS-1:0] release_issue;
  logic       [  BANK_ID_W-1:0] release_bank_id;

  assign act_take = phy_rh_act_i.valid && regs_rh_cfg_i.enable;

  // Replayed ACTs count like placed ones, and an RFMsb covers its bank index
  // in every bank group, so neither the replay flag nor the RFM's group is used
  logic unused_inputs;

  assign unused_inputs = phy_rh_act_i.replayed ^ (^ref_rh_rfm_i.bg);

  // A release of the bank in the update stage is claimed there anyway
  for (genvar h = 0; h < RH_HOT_ROWS; h++) begin : g_release_ready
    assign release_ready[h] = (hot_q[h].state == HOT_RELEASED)
                              && !(update_op_q.valid && (update_op_q.bank_id == hot_q[h].bank_id));
  end

  always_comb begin
    release_pick = '0;
    release_bank_id = '0;
    for (int h = RH_HOT_ROWS - 1; h >= 0; h--) begin
      if (release_ready[h]) begin
        release_pick = RH_HOT_ROWS'(1) << h;
        release_bank_id = hot_q[h].bank_id;
      end
    end
  end

  assign release_issue = act_take ? '0 : release_pick;

  always_comb begin
    issue_op = '0;
    issue_op.generation = generation_q;
    if (act_take) begin
      issue_op.valid   = 1'b1;
      issue_op.is_act  = 1'b1;
      issue_op.bank_id = {phy_rh_act_i.bg, phy_rh_act_i.bank};
      issue_op.row     = phy_rh_act_i.row;
      issue_op.host    = phy_rh_act_i.host;
      issue_op.scrub   = phy_rh_act_i.scrub;
    end else if (|release_pick) begin
      issue_op.valid   = 1'b1;
      issue_op.bank_id = release_bank_id;
    end
  end

  // The word's source is chosen here, so that the update stage only selects.
  // The operation now in the update stage will be in write-back, and the one
  // in write-back will be the written copy. The source is worked out for the
  // ACT and for each hot row at once, and the issue choice only selects, to
  // keep the release pick off the bank lookups.
  logic issue_from_write;
  logic issue_from_written;
  logic issue_empty;

  typedef struct packed {
    logic from_write;
    logic from_written;
    logic empty;
  } word_source_t;

  function automatic word_source_t source_of(input logic [BANK_ID_W-1:0] bank_id);
    word_source_t source;
    source.from_write = update_op_q.valid && (update_op_q.bank_id == bank_id)
                        && (update_op_q.generation == generation_q);
    source.from_written = write_op_q.valid && (write_op_q.bank_id == bank_id)
                          && (write_op_q.generation == generation_q);
    source.empty = clear_q || (empty_q[bank_id] && !source.from_written);
    return source;
  endfunction

  word_source_t                   act_source;
  word_source_t [RH_HOT_ROWS-1:0] release_source;
  word_source_t                   issue_source;

  // Procedural, so that the state that the function reads is in the sensitivity
  always_comb begin
    act_source = source_of({phy_rh_act_i.bg, phy_rh_act_i.bank});
    for (int h = 0; h < RH_HOT_ROWS; h++) begin
      release_source[h] = source_of(hot_q[h].bank_id);
    end
  end

  always_comb begin
    issue_source = act_source;
    if (!act_take) begin
      issue_source = '0;
      for (int h = 0; h < RH_HOT_ROWS; h++) begin
        issue_source = issue_source | (release_pick[h] ? release_source[h] : '0);
      end
    end
  end

  assign issue_from_write   = issue_source.from_write;
  assign issue_from_written = issue_source.from_written;
  assign issue_empty        = issue_source.empty;

  // The choice goes to the update stage one-hot, with a copy for each entry
  // and one for the count order, because a single select would drive every
  // bit of the word
  typedef struct packed {
    logic write;
    logic written;
    logic ram;
  } word_pick_t;

  word_pick_t                issue_pick;
  word_pick_t [RH_ENTRIES:0] update_pick_q;

  assign issue_pick = '{
          write: issue_from_write,
          written: !issue_from_write && issue_from_written,
          ram: !issue_from_write && !issue_from_written && !issue_empty
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_op_q <= '0;
    end else if (issue_op.valid || update_op_q.valid) begin
      update_op_q <= issue_op;
    end
  end

  // The choice is loaded in every cycle, because it means nothing without a
  // valid operation and its enable would sit behind the release pick
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_pick_q <= '0;
    end else begin
      update_pick_q <= {(RH_ENTRIES + 1) {issue_pick}};
    end
  end

  // Table RAM. It is read whenever an ACT or a release may issue, which
  // keeps the read enable of the macros off the release pick.
  table_word_t ram_word;
  logic        read_enable;

  always_comb begin
    read_enable = act_take;
    for (int h = 0; h < RH_HOT_ROWS; h++) begin
      read_enable = read_enable || (hot_q[h].state == HOT_RELEASED);
    end
  end

  mch_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(NUM_BANKS)
  ) u_table_ram (
      .clk      (clk),
      .wr_en_i  (write_op_q.valid),
      .wr_addr_i(write_op_q.bank_id),
      .wr_data_i(write_word_q),
      .rd_en_i  (read_enable),
      .rd_addr_i(issue_op.bank_id),
      .rd_data_o(ram_word)
  );

  // Only a write-back of the current generation fills its bank again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      empty_q <= '1;
    end else if (clear_q) begin
      empty_q <= '1;
    end else if (write_op_q.valid && (write_op_q.generation == generation_q)) begin
      empty_q[write_op_q.bank_id] <= 1'b0;
    end
  end

  // Copy of the word written last cycle, which the RAM read of that cycle missed
  table_word_t written_word_q;

  always_ff @(posedge clk) begin
    if (write_op_q.valid) begin
      written_word_q <= write_word_q;
    end
  end

  // Update stage: current word
  table_word_t word;

  for (genvar i = 0; i < RH_ENTRIES; i++) begin : g_current
    assign word[i] = (update_pick_q[i].write ? write_word_q[i] : '0)
                     | (update_pick_q[i].written ? written_word_q[i] : '0)
                     | (update_pick_q[i].ram ? ram_word[i] : '0);
  end

  // Releases of this bank, applied before the ACT's own update
  logic [RH_HOT_ROWS-1:0] claim;
  logic [ RH_ENTRIES-1:0] released;

  for (genvar h = 0; h < RH_HOT_ROWS; h++) begin : g_claim
    assign claim[h] = update_op_q.valid && (update_op_q.bank_id == hot_q[h].bank_id)
                      && ((hot_q[h].state == HOT_RELEASED) || (hot_q[h].state == HOT_ISSUED));
  end

  always_comb begin
    released = '0;
    for (int i = 0; i < RH_ENTRIES; i++) begin
      for (int h = 0; h < RH_HOT_ROWS; h++) begin
        if (claim[h] && (hot_q[h].index == RH_ENTRY_IDX_W'(i)) && (word[i].count != '0)
            && (word[i].row == hot_q[h].row)) begin
          released[i] = 1'b1;
        end
      end
    end
  end

  // Hit and smallest count
  logic [RH_ENTRIES-1:0] hit;
  logic [RH_ENTRIES-1:0] smallest;
  logic [RH_ENTRIES-1:0] chosen;

  for (genvar i = 0; i < RH_ENTRIES; i++) begin : g_hit
    assign hit[i] = update_op_q.is_act && (word[i].count != '0) && (word[i].row == update_op_q.row);
  end

  // Count order, bit (i, j) for j < i set when entry i is below entry j. Each
  // source word is compared on its own and the results are selected, so the
  // compares start from flops rather than after the word choice. The written
  // copy keeps the order worked out for it in the cycle before.
  typedef logic [RH_ENTRIES-1:0][RH_ENTRIES-1:0] order_t;

  function automatic order_t order_of(input table_word_t source);
    order_t below;
    below = '0;
    for (int i = 0; i < RH_ENTRIES; i++) begin
      for (int j = 0; j < i; j++) begin
        below[i][j] = source[i].count < source[j].count;
      end
    end
    return below;
  endfunction

  order_t count_below;
  order_t write_below;
  order_t ram_below;
  order_t written_below_q;

  always_comb begin
    write_below = order_of(write_word_q);
    ram_below   = order_of(ram_word);
  end

  always_ff @(posedge clk) begin
    if (write_op_q.valid) begin
      written_below_q <= write_below;
    end
  end

  assign count_below = (update_pick_q[RH_ENTRIES].write ? write_below : '0)
                       | (update_pick_q[RH_ENTRIES].written ? written_below_q : '0)
                       | (update_pick_q[RH_ENTRIES].ram ? ram_below : '0);

  // Entry i is smallest when below every lower entry and not above any higher one
  always_comb begin
    for (int i = 0; i < RH_ENTRIES; i++) begin
      smallest[i] = 1'b1;
      for (int j = 0; j < RH_ENTRIES; j++) begin
        if (j < i) begin
          smallest[i] = smallest[i] && count_below[i][j];
        end else if (j > i) begin
          smallest[i] = smallest[i] && !count_below[j][i];
        end
      end
    end
  end

  assign chosen = !update_op_q.is_act ? '0 : (|hit) ? hit : smallest;

  // New values, computed for every entry and selected by the choice
  logic        [    RH_ENTRIES-1:0]                 saturated;
  logic        [    RH_ENTRIES-1:0][RH_COUNT_W-1:0] base_ref;
  logic        [    RH_ENTRIES-1:0][RH_COUNT_W-1:0] count_up;
  logic        [    RH_ENTRIES-1:0][RH_COUNT_W-1:0] hit_reference;
  logic        [    RH_ENTRIES-1:0][RH_COUNT_W-1:0] ref_down;
  logic        [    RH_ENTRIES-1:0][RH_COUNT_W-1:0] miss_reference;
  logic        [    RH_ENTRIES-1:0][RH_COUNT_W-1:0] hit_rise;
  table_word_t                                      word_next;
  logic        [    RH_COUNT_W-1:0]                 chosen_rise;
  logic        [RH_ENTRY_IDX_W-1:0]                 chosen_index;

  // A saturated count moves the reference down instead
  for (genvar i = 0; i < RH_ENTRIES; i++) begin : g_entry_next
    assign saturated[i] = (word[i].count == COUNT_MAX);
    assign base_ref[i]  = released[i] ? word[i].count : word[i].ref_count;
    assign count_up[i]  = saturated[i] ? COUNT_MAX : word[i].count + COUNT_ONE;
    assign ref_down[i]  = (word[i].ref_count != '0) ? word[i].ref_count - COUNT_ONE : '0;

    // A released saturated entry has its reference at the maximum, one below
    // after the hit. Taking that case apart keeps the decrement off the
    // release compare.
    always_comb begin
      if (!saturated[i]) begin
        hit_reference[i] = base_ref[i];
      end else if (released[i]) begin
        hit_reference[i] = COUNT_MAX - COUNT_ONE;
      end else begin
        hit_reference[i] = ref_down[i];
      end
    end
    assign miss_reference[i] = saturated[i] ? COUNT_MAX - COUNT_ONE : word[i].count;

    // Rise after a hit, count_up - hit_reference, with the release taken
    // last so that the subtraction does not wait for the release compare
    always_comb begin
      if (released[i]) begin
        hit_rise[i] = COUNT_ONE;
      end else if (saturated[i]) begin
        hit_rise[i] = COUNT_MAX - ref_down[i];
      end else begin
        hit_rise[i] = word[i].count - word[i].ref_count + COUNT_ONE;
      end
    end
  end

  always_comb begin
    chosen_index = '0;
    for (int i = 0; i < RH_ENTRIES; i++) begin
      word_next[i] = '{row: word[i].row, count: word[i].count, ref_count: base_ref[i]};
      if (chosen[i]) begin
        word_next[i] = '{
            row: update_op_q.row,
            count: count_up[i],
            ref_count: hit[i] ? hit_reference[i] : miss_reference[i]
        };
        chosen_index = RH_ENTRY_IDX_W'(i);
      end
    end
  end

  // Rise of the chosen row, count minus reference after the update. A new
  // row always starts one above its reference, so only a hit needs its entry's
  // rise, which is worked out for every entry beside the choice.
  always_comb begin
    chosen_rise = '0;
    for (int i = 0; i < RH_ENTRIES; i++) begin
      chosen_rise = chosen_rise | (hit[i] ? hit_rise[i] : '0);
    end
    if (!(|hit)) begin
      chosen_rise = update_op_q.is_act ? COUNT_ONE : '0;
    end
  end

  logic [    RH_COUNT_W-1:0] write_rise_q;
  logic [RH_ENTRY_IDX_W-1:0] write_index_q;

  logic                      write_covered_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_op_q      <= '0;
      write_covered_q <= 1'b0;
    end else if (update_op_q.valid || write_op_q.valid) begin
      write_op_q      <= update_op_q;
      write_covered_q <= update_op_q.valid && rfm_bank[update_op_q.bank_id];
    end
  end

  always_ff @(posedge clk) begin
    if (update_op_q.valid) begin
      write_word_q  <= word_next;
      write_rise_q  <= chosen_rise;
      write_index_q <= chosen_index;
    end
  end

  // Write-back stage: hot check
  logic          [ RH_COUNT_W-1:0] limit;
  logic          [ RH_COUNT_W-1:0] rise;
  logic          [RH_HOT_ROWS-1:0] already_hot;
  logic                            already_waiting;
  logic                            check_pass;
  mch_hot_wait_t                   check_row;

  assign limit = (regs_rh_cfg_i.limit == '0) ? COUNT_ONE : regs_rh_cfg_i.limit;
  assign rise  = write_rise_q;

  for (genvar h = 0; h < RH_HOT_ROWS; h++) begin : g_already_hot
    assign already_hot[h] = (hot_q[h].state != HOT_FREE) && (hot_q[h].bank_id == write_op_q.bank_id)
                            && (hot_q[h].row == write_op_q.row);
  end

  assign already_waiting = waiting_q.valid && (waiting_q.bank_id == write_op_q.bank_id)
                           && (waiting_q.row == write_op_q.row);

  assign check_pass = write_op_q.valid && write_op_q.is_act && (rise >= limit) && !(|already_hot)
                      && !already_waiting;

  // An RFM reported after the ACT's own cycle has covered the row already
  assign check_row = '{
          valid: check_pass,
          released: write_covered_q || rfm_bank[write_op_q.bank_id],
          bank_id: write_op_q.bank_id,
          row: write_op_q.row,
          index: write_index_q,
          host: write_op_q.host,
          scrub: write_op_q.scrub
      };

  // Hot table: one row enters per cycle, the waiting one first
  logic          [RH_HOT_ROWS-1:0] free;
  logic          [RH_HOT_ROWS-1:0] free_pick;
  logic                            move_waiting;
  logic                            enter_direct;
  logic                            wait_check;
  mch_hot_wait_t                   entering;
  logic          [RH_HOT_ROWS-1:0] enter;
  logic          [RH_HOT_ROWS-1:0] enter_held;

  for (genvar h = 0; h < RH_HOT_ROWS; h++) begin : g_free
    assign free[h] = (hot_q[h].state == HOT_FREE);
  end

  always_comb begin
    free_pick = '0;
    for (int h = RH_HOT_ROWS - 1; h >= 0; h--) begin
      if (free[h]) begin
        free_pick = RH_HOT_ROWS'(1) << h;
      end
    end
  end

  assign move_waiting = waiting_q.valid && (|free);
  assign enter_direct = check_row.valid && !waiting_q.valid && (|free);
  assign wait_check   = check_row.valid && !enter_direct && (!waiting_q.valid || move_waiting);
  assign enter        = (move_waiting || enter_direct) ? free_pick : '0;
  assign enter_held   = entering.released ? '0 : enter;

  // A waiting row that an RFM covers enters released and asks for nothing
  always_comb begin
    entering = waiting_q.valid ? waiting_q : check_row;
    entering.released = entering.released || rfm_bank[entering.bank_id];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else if (wait_check) begin
      waiting_q <= check_row;
    end else if (move_waiting) begin
      waiting_q <= '0;
    end else if (waiting_q.valid) begin
      waiting_q.released <= entering.released;
    end
  end

  // RFM release: held rows of the covered banks
  logic [RH_HOT_ROWS-1:0] rfm_covers;

  for (genvar h = 0; h < RH_HOT_ROWS; h++) begin : g_rfm_covers
    assign rfm_covers[h] = (hot_q[h].state == HOT_HELD) && rfm_bank[hot_q[h].bank_id];
  end

  for (genvar h = 0; h < RH_HOT_ROWS; h++) begin : g_hot_entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hot_q[h] <= '0;
      end else if (enter[h]) begin
        hot_q[h] <= '{
            state: entering.released ? HOT_RELEASED : HOT_HELD,
            bank_id: entering.bank_id,
            row: entering.row,
            index: entering.index
        };
      end else if (claim[h]) begin
        hot_q[h].state <= HOT_FREE;
      end else if (release_issue[h]) begin
        hot_q[h].state <= HOT_ISSUED;
      end else if (rfm_covers[h]) begin
        hot_q[h].state <= HOT_RELEASED;
      end
    end
  end

  // Event with each row that enters
  mch_event_t log_event_q;
  logic       log_event_valid;

  assign log_event_valid = entering.valid && (|free);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_event_q <= '0;
    end else if (log_event_valid || log_event_q.valid) begin
      log_event_q <= '{
          valid: log_event_valid,
          kind: EVT_ROW_HAMMER,
          src: entering.scrub ? EVT_SRC_SCRUB : EVT_SRC_CMD,
          dram: '{
              bg: entering.bank_id[BANK_ID_W-1:BANK_W],
              bank: entering.bank_id[BANK_W-1:0],
              row: entering.row,
              col: '0
          },
          chip: '0,
          syndrome: '0,
          host: entering.host
      };
    end
  end

  assign rh_log_event_o = log_event_q;
  assign rh_regs_hot_o  = log_event_q.valid;

  // Oldest held row asks for its RFM
  logic [RH_HOT_ROWS-1:0]                  held;
  logic [RH_HOT_ROWS-1:0][RH_HOT_ROWS-1:0] held_older;
  logic [RH_HOT_ROWS-1:0]                  oldest;

  for (genvar h = 0; h < RH_HOT_ROWS; h++) begin : g_held
    assign held[h]   = (hot_q[h].state == HOT_HELD);
    assign oldest[h] = held[h] && !(|held_older[h]);
  end

  mch_age_matrix #(
      .N(RH_HOT_ROWS)
  ) u_age (
      .clk     (clk),
      .rst_n   (rst_n),
      .insert_i(enter_held),
      .remove_i(rfm_covers),
      .older_o (held_older)
  );

  always_comb begin
    rh_ref_rfm_req_o = '0;
    rh_ref_rfm_req_o.valid = |held;
    rh_ref_rfm_req_o.all_bank = regs_rh_cfg_i.rfm_all_bank;
    for (int h = 0; h < RH_HOT_ROWS; h++) begin
      if (oldest[h]) begin
        rh_ref_rfm_req_o.bg   = hot_q[h].bank_id[BANK_ID_W-1:BANK_W];
        rh_ref_rfm_req_o.bank = hot_q[h].bank_id[BANK_W-1:0];
      end
    end
  end

  // Holds
  for (genvar h = 0; h < RH_HOT_ROWS; h++) begin : g_hot_out
    assign rh_sched_hot_o[h] = '{
            valid: held[h],
            bg: hot_q[h].bank_id[BANK_ID_W-1:BANK_W],
            bank: hot_q[h].bank_id[BANK_W-1:0],
            row: hot_q[h].row
        };
  end

  assign rh_sched_hot_full_o = waiting_q.valid;

endmodule
