// Shared error log. Read events from the subchannels are registered, counted
// per chip and pushed into a small FIFO per subchannel, and command events
// (replay failure, row hammer) into a second one with two push ports. One
// event per cycle is drained from those FIFOs in round-robin order into a
// stage that adds the line address, and from there into the record queue,
// which software reads and pops through the register file. A chip whose count
// reaches the threshold is marked failed when its subchannel has none yet.
module mch_error_log
  import mch_pkg::*;
#(
    parameter  int NUM_CHANNELS = 2,
    localparam int NUM_SUBCH    = NUM_CHANNELS * SUBCH_PER_CHANNEL
) (
    input logic clk,
    input logic rst_n,

    // Subchannel events
    input mch_event_t [NUM_SUBCH-1:0] sub_log_event_i,
    input mch_event_t [NUM_SUBCH-1:0] sub_log_replay_event_i,
    input mch_event_t [NUM_SUBCH-1:0] sub_log_rh_event_i,

    // Register file
    input mch_errlog_cfg_t regs_log_cfg_i,
    input mch_map_cfg_t regs_log_map_i,
    input logic regs_log_map_write_i,
    input mch_failed_chip_t [NUM_SUBCH-1:0] regs_log_failed_chip_i,
    input logic [NUM_SUBCH-1:0][NUM_CHIPS-1:0] regs_log_count_clear_i,
    input logic regs_log_pop_i,
    output logic [NUM_SUBCH-1:0][NUM_CHIPS-1:0][CHIP_COUNT_W-1:0] log_regs_chip_errors_o,
    output mch_failed_chip_t [NUM_SUBCH-1:0] log_regs_mark_o,
    output logic [NUM_SUBCH-1:0][OVERFLOW_W-1:0] log_regs_overflow_o,
    output logic log_regs_record_valid_o,
    output mch_record_t log_regs_record_o,
    output logic [ADDR_W-1:0] log_regs_record_line_o,
    output logic [RECORD_COUNT_W-1:0] log_regs_record_count_o,
    output logic [LOST_COUNT_W-1:0] log_regs_lost_o,
    output logic log_regs_record_added_o
);

  localparam int RECORD_W = $bits(mch_record_t);
  localparam int ENTRY_W = $bits(mch_record_entry_t);
  localparam int EVENT_COUNT_W = $clog2(EVENT_FIFO_DEPTH + 1);
  localparam int CMD_FIFO_DEPTH = 2;
  localparam int CMD_FIFO_COUNT_W = $clog2(CMD_FIFO_DEPTH + 1);
  localparam int NUM_FIFOS = 2 * NUM_SUBCH;
  localparam int FIFO_INDEX_W = $clog2(NUM_FIFOS);
  localparam int FIELD_INDEX_W = $clog2(MAP_FIELDS);
  localparam int FIELD_SLOTS = 1 << FIELD_INDEX_W;

  // Input stage
  mch_event_t [NUM_SUBCH-1:0] event_q;
  mch_event_t [NUM_SUBCH-1:0] replay_event_q;
  mch_event_t [NUM_SUBCH-1:0] rh_event_q;

  for (genvar sub = 0; sub < NUM_SUBCH; sub++) begin : g_event_in
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        event_q[sub] <= '0;
      end else if (sub_log_event_i[sub].valid || event_q[sub].valid) begin
        event_q[sub] <= sub_log_event_i[sub];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        replay_event_q[sub] <= '0;
      end else if (sub_log_replay_event_i[sub].valid || replay_event_q[sub].valid) begin
        replay_event_q[sub] <= sub_log_replay_event_i[sub];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rh_event_q[sub] <= '0;
      end else if (sub_log_rh_event_i[sub].valid || rh_event_q[sub].valid) begin
        rh_event_q[sub] <= sub_log_rh_event_i[sub];
      end
    end
  end

  // Per-chip counters. The compare runs a cycle after the increment, on the
  // registered count, to keep the 16-bit add and compare in separate cycles.
  logic [NUM_SUBCH-1:0][NUM_CHIPS-1:0][CHIP_COUNT_W-1:0] count_q;
  logic [NUM_SUBCH-1:0][NUM_CHIPS-1:0]                   count_hit;
  logic [NUM_SUBCH-1:0][NUM_CHIPS-1:0]                   count_hit_q;
  logic [NUM_SUBCH-1:0][NUM_CHIPS-1:0]                   threshold_reached;
  logic                                                  threshold_on;

  assign threshold_on = (regs_log_cfg_i.threshold != '0);

  for (genvar sub = 0; sub < NUM_SUBCH; sub++) begin : g_count_sub
    for (genvar chip = 0; chip < NUM_CHIPS; chip++) begin : g_count_chip
      assign count_hit[sub][chip] = event_q[sub].valid && (event_q[sub].kind == EVT_CORRECTED)
                                    && (event_q[sub].chip == CHIP_IDX_W'(chip));

      // A clear in the cycle of an event keeps that event
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q[sub][chip] <= '0;
        end else if (regs_log_count_clear_i[sub][chip]) begin
          count_q[sub][chip] <= CHIP_COUNT_W'(count_hit[sub][chip]);
        end else if (count_hit[sub][chip] && (count_q[sub][chip] != '1)) begin
          count_q[sub][chip] <= count_q[sub][chip] + CHIP_COUNT_W'(1);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_hit_q[sub][chip] <= 1'b0;
        end else if (count_hit[sub][chip] || count_hit_q[sub][chip]) begin
          count_hit_q[sub][chip] <= count_hit[sub][chip];
        end
      end

      assign threshold_reached[sub][chip] = count_hit_q[sub][chip] && threshold_on
                                            && (count_q[sub][chip] >= regs_log_cfg_i.threshold);
    end
  end

  assign log_regs_chip_errors_o = count_q;

  // Failed-chip mark, at most one chip per subchannel and cycle
  // The mark leaves a flop, a cycle after its compare, so that neither the
  // threshold nor FAILED_CHIP reaches the output in the same cycle. The
  // register file writes it only while its FAILED_CHIP is still clear.
  mch_failed_chip_t [NUM_SUBCH-1:0] mark_next;
  mch_failed_chip_t [NUM_SUBCH-1:0] mark_q;

  always_comb begin
    for (int sub = 0; sub < NUM_SUBCH; sub++) begin
      mark_next[sub] = '0;
      for (int chip = 0; chip < NUM_CHIPS; chip++) begin
        if (threshold_reached[sub][chip]) begin
          mark_next[sub].chip = mark_next[sub].chip | CHIP_IDX_W'(chip);
        end
      end
      mark_next[sub].valid = (|threshold_reached[sub]) && !regs_log_failed_chip_i[sub].valid;
    end
  end

  for (genvar sub = 0; sub < NUM_SUBCH; sub++) begin : g_mark
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mark_q[sub] <= '0;
      end else if (mark_q[sub].valid || mark_next[sub].valid) begin
        mark_q[sub] <= mark_next[sub];
      end
    end
  end

  assign log_regs_mark_o = mark_q;

  // Record of an event, tagged with its subchannel
  function automatic mch_record_t record_of(mch_event_t source_event,
                                            logic [SUBCH_IDX_W-1:0] subch);
    mch_record_t record;
    record.kind     = source_event.kind;
    record.src      = source_event.src;
    record.subch    = subch;
    record.dram     = source_event.dram;
    record.chip     = source_event.chip;
    record.syndrome = source_event.syndrome;
    record.host     = source_event.host;
    return record;
  endfunction

  // Event FIFOs. The read event FIFOs take drain indices 0 to NUM_SUBCH - 1
  // and the command event FIFOs the indices above.
  mch_record_t [NUM_FIFOS-1:0]                    event_head;
  logic        [NUM_SUBCH-1:0]                    event_ready;
  logic        [NUM_FIFOS-1:0]                    event_pending;
  logic        [NUM_FIFOS-1:0]                    drain_grant;
  logic        [NUM_SUBCH-1:0][EVENT_COUNT_W-1:0] unused_event_count;
  logic        [NUM_SUBCH-1:0]                    event_dropped;

  for (genvar sub = 0; sub < NUM_SUBCH; sub++) begin : g_event_fifo
    mch_fifo #(
        .WIDTH(RECORD_W),
        .DEPTH(EVENT_FIFO_DEPTH)
    ) u_event_fifo (
        .clk         (clk),
        .rst_n       (rst_n),
        .push_valid_i(event_q[sub].valid),
        .push_data_i (record_of(event_q[sub], SUBCH_IDX_W'(sub))),
        .push_ready_o(event_ready[sub]),
        .pop_valid_o (event_pending[sub]),
        .pop_data_o  (event_head[sub]),
        .pop_ready_i (drain_grant[sub]),
        .count_o     (unused_event_count[sub])
    );

    assign event_dropped[sub] = event_q[sub].valid && !event_ready[sub];
  end

  // Command event FIFOs. The replay failure is on the first push port, so with
  // one entry free the row-hammer event of the same cycle is the one dropped.
  logic        [NUM_SUBCH-1:0][                 1:0] cmd_push_valid;
  mch_record_t [NUM_SUBCH-1:0][                 1:0] cmd_push_record;
  logic        [NUM_SUBCH-1:0][                 1:0] cmd_push_ready;
  logic        [NUM_SUBCH-1:0][CMD_FIFO_COUNT_W-1:0] unused_cmd_count;
  logic        [NUM_SUBCH-1:0]                       replay_dropped;
  logic        [NUM_SUBCH-1:0]                       rh_dropped;

  for (genvar sub = 0; sub < NUM_SUBCH; sub++) begin : g_cmd_fifo
    assign cmd_push_valid[sub] = {rh_event_q[sub].valid, replay_event_q[sub].valid};
    assign cmd_push_record[sub] = {
      record_of(rh_event_q[sub], SUBCH_IDX_W'(sub)),
      record_of(replay_event_q[sub], SUBCH_IDX_W'(sub))
    };

    mch_fifo #(
        .WIDTH     (RECORD_W),
        .DEPTH     (CMD_FIFO_DEPTH),
        .PUSH_PORTS(2)
    ) u_cmd_fifo (
        .clk         (clk),
        .rst_n       (rst_n),
        .push_valid_i(cmd_push_valid[sub]),
        .push_data_i (cmd_push_record[sub]),
        .push_ready_o(cmd_push_ready[sub]),
        .pop_valid_o (event_pending[NUM_SUBCH+sub]),
        .pop_data_o  (event_head[NUM_SUBCH+sub]),
        .pop_ready_i (drain_grant[NUM_SUBCH+sub]),
        .count_o     (unused_cmd_count[sub])
    );

    assign replay_dropped[sub] = replay_event_q[sub].valid && !cmd_push_ready[sub][0];
    assign rh_dropped[sub]     = rh_event_q[sub].valid && !cmd_push_ready[sub][1];
  end

  // Drops of all three pushes of a subchannel count in its overflow count
  logic [NUM_SUBCH-1:0][OVERFLOW_W-1:0] overflow_q;
  logic [NUM_SUBCH-1:0][  OVERFLOW_W:0] overflow_sum;
  logic [NUM_SUBCH-1:0]                 any_dropped;

  for (genvar sub = 0; sub < NUM_SUBCH; sub++) begin : g_overflow
    assign any_dropped[sub] = event_dropped[sub] || replay_dropped[sub] || rh_dropped[sub];
    assign overflow_sum[sub] = {1'b0, overflow_q[sub]} + (OVERFLOW_W + 1)'(event_dropped[sub])
                               + (OVERFLOW_W + 1)'(replay_dropped[sub])
                               + (OVERFLOW_W + 1)'(rh_dropped[sub]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        overflow_q[sub] <= '0;
      end else if (any_dropped[sub]) begin
        overflow_q[sub] <= overflow_sum[sub][OVERFLOW_W] ? '1 : OVERFLOW_W'(overflow_sum[sub]);
      end
    end
  end

  assign log_regs_overflow_o = overflow_q;

  // Inverse address map. For every line bit we keep the lowest MAP_SEL field
  // that selects it. The table is rebuilt in the cycle after a MAP_SEL write
  // (and after reset), so in that cycle it is stale and the line stage holds
  // its record.
  logic [ADDR_W-1:0][   MAP_FIELDS-1:0] field_match;
  logic [ADDR_W-1:0][   MAP_FIELDS-1:0] field_first;
  logic [ADDR_W-1:0][FIELD_INDEX_W-1:0] line_field;
  logic [ADDR_W-1:0]                    line_selected;
  logic [ADDR_W-1:0][FIELD_INDEX_W-1:0] line_field_q;
  logic [ADDR_W-1:0]                    line_selected_q;
  logic                                 map_stale_q;

  for (genvar line_bit = 0; line_bit < ADDR_W; line_bit++) begin : g_line_bit
    for (genvar field = 0; field < MAP_FIELDS; field++) begin : g_field
      // With one channel the channel field selects nothing
      if (field == MAP_CHANNEL && NUM_CHANNELS == 1) begin : g_no_channel
        assign field_match[line_bit][field] = 1'b0;
      end else begin : g_select
        assign field_match[line_bit][field] = (regs_log_map_i.sel[field] == MAP_SEL_W'(line_bit));
      end

      if (field == 0) begin : g_lowest
        assign field_first[line_bit][field] = field_match[line_bit][field];
      end else begin : g_above
        assign field_first[line_bit][field] = field_match[line_bit][field]
                                              && !(|field_match[line_bit][field-1:0]);
      end
    end

    always_comb begin
      line_field[line_bit] = '0;
      for (int field = 0; field < MAP_FIELDS; field++) begin
        line_field[line_bit] = line_field[line_bit]
                               | (field_first[line_bit][field] ? FIELD_INDEX_W'(field) : '0);
      end
    end

    assign line_selected[line_bit] = |field_match[line_bit];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_stale_q <= 1'b1;
    end else if (map_stale_q || regs_log_map_write_i) begin
      map_stale_q <= regs_log_map_write_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_field_q    <= '0;
      line_selected_q <= '0;
    end else if (map_stale_q) begin
      line_field_q    <= line_field;
      line_selected_q <= line_selected;
    end
  end

  // Round-robin drain into the line stage, which holds while the table is stale
  logic                           line_hold;
  logic        [   NUM_FIFOS-1:0] drain_request;
  logic                           drain_valid;
  logic        [FIFO_INDEX_W-1:0] unused_drain_index;
  mch_record_t                    drain_record;
  logic                           drain_valid_q;
  mch_record_t                    drain_record_q;

  assign line_hold     = drain_valid_q && map_stale_q;
  assign drain_request = line_hold ? '0 : event_pending;

  mch_rr_pick #(
      .N(NUM_FIFOS)
  ) u_drain_pick (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_i        (drain_request),
      .advance_i    (drain_valid),
      .grant_o      (drain_grant),
      .grant_valid_o(drain_valid),
      .grant_index_o(unused_drain_index)
  );

  always_comb begin
    drain_record = '0;
    for (int fifo = 0; fifo < NUM_FIFOS; fifo++) begin
      drain_record = drain_record | (drain_grant[fifo] ? event_head[fifo] : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_valid_q <= 1'b0;
    end else if (!line_hold && (drain_valid || drain_valid_q)) begin
      drain_valid_q <= drain_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_record_q <= '0;
    end else if (drain_valid) begin
      drain_record_q <= drain_record;
    end
  end

  // Line address. The channel is the upper bit of the subchannel index.
  logic              [FIELD_SLOTS-1:0] record_field_bit;
  logic              [     ADDR_W-1:0] record_line;
  logic                                record_push;
  mch_record_entry_t                   record_entry;

  always_comb begin
    record_field_bit                   = '0;
    record_field_bit[MAP_CHANNEL]      = drain_record_q.subch[SUBCH_IDX_W-1];
    record_field_bit[MAP_SUBCH]        = drain_record_q.subch[0];
    record_field_bit[MAP_BG+:BG_W]     = drain_record_q.dram.bg;
    record_field_bit[MAP_BANK+:BANK_W] = drain_record_q.dram.bank;
    record_field_bit[MAP_ROW+:ROW_W]   = drain_record_q.dram.row;
    record_field_bit[MAP_COL+:COL_W]   = drain_record_q.dram.col;
  end

  for (genvar line_bit = 0; line_bit < ADDR_W; line_bit++) begin : g_record_line
    assign record_line[line_bit] = line_selected_q[line_bit]
                                   && record_field_bit[line_field_q[line_bit]];
  end

  assign record_push  = drain_valid_q && !map_stale_q;
  assign record_entry = '{record: drain_record_q, line: record_line};

  // Record queue, popped by software
  logic                                 record_ready;
  logic              [LOST_COUNT_W-1:0] lost_q;
  mch_record_entry_t                    record_head;

  mch_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(RECORD_DEPTH)
  ) u_record_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(record_push),
      .push_data_i (record_entry),
      .push_ready_o(record_ready),
      .pop_valid_o (log_regs_record_valid_o),
      .pop_data_o  (record_head),
      .pop_ready_i (regs_log_pop_i),
      .count_o     (log_regs_record_count_o)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q <= '0;
    end else if (record_push && !record_ready && (lost_q != '1)) begin
      lost_q <= lost_q + LOST_COUNT_W'(1);
    end
  end

  assign log_regs_record_o = record_head.record;
  assign log_regs_record_line_o = record_head.line;
  assign log_regs_lost_o = lost_q;
  assign log_regs_record_added_o = record_push && record_ready;

endmodule
