// Checker for mch_error_log
module mch_error_log_chk
  import mch_pkg::*;
#(
    parameter  int NUM_CHANNELS = 2,
    localparam int NUM_SUBCH    = NUM_CHANNELS * SUBCH_PER_CHANNEL,
    localparam int NUM_FIFOS    = 2 * NUM_SUBCH
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input mch_event_t [NUM_SUBCH-1:0] sub_log_event_i,
    input mch_event_t [NUM_SUBCH-1:0] sub_log_replay_event_i,
    input mch_event_t [NUM_SUBCH-1:0] sub_log_rh_event_i,
    input mch_errlog_cfg_t regs_log_cfg_i,
    input mch_map_cfg_t regs_log_map_i,
    input logic regs_log_map_write_i,
    input mch_failed_chip_t [NUM_SUBCH-1:0] regs_log_failed_chip_i,
    input logic [NUM_SUBCH-1:0][NUM_CHIPS-1:0] regs_log_count_clear_i,
    input logic regs_log_pop_i,
    input logic [NUM_SUBCH-1:0][NUM_CHIPS-1:0][CHIP_COUNT_W-1:0] log_regs_chip_errors_o,
    input mch_failed_chip_t [NUM_SUBCH-1:0] log_regs_mark_o,
    input mch_failed_chip_t [NUM_SUBCH-1:0] mark_next,
    input logic [NUM_SUBCH-1:0][OVERFLOW_W-1:0] log_regs_overflow_o,
    input logic log_regs_record_valid_o,
    input logic [ADDR_W-1:0] log_regs_record_line_o,
    input logic [RECORD_COUNT_W-1:0] log_regs_record_count_o,
    input logic [LOST_COUNT_W-1:0] log_regs_lost_o,
    input logic log_regs_record_added_o,

    // Internal
    input mch_event_t  [NUM_SUBCH-1:0]                event_q,
    input mch_event_t  [NUM_SUBCH-1:0]                replay_event_q,
    input mch_event_t  [NUM_SUBCH-1:0]                rh_event_q,
    input logic        [NUM_SUBCH-1:0][NUM_CHIPS-1:0] count_hit,
    input logic        [NUM_SUBCH-1:0][NUM_CHIPS-1:0] count_hit_q,
    input logic        [NUM_SUBCH-1:0]                event_ready,
    input logic        [NUM_SUBCH-1:0]                event_dropped,
    input logic        [NUM_SUBCH-1:0][          1:0] cmd_push_valid,
    input mch_record_t [NUM_SUBCH-1:0][          1:0] cmd_push_record,
    input logic        [NUM_SUBCH-1:0][          1:0] cmd_push_ready,
    input logic        [NUM_SUBCH-1:0]                replay_dropped,
    input logic        [NUM_SUBCH-1:0]                rh_dropped,
    input logic        [NUM_FIFOS-1:0]                event_pending,
    input mch_record_t [NUM_FIFOS-1:0]                event_head,
    input logic        [NUM_FIFOS-1:0]                drain_grant,
    input logic                                       drain_valid,
    input mch_record_t                                drain_record,
    input logic                                       drain_valid_q,
    input mch_record_t                                drain_record_q,
    input logic                                       map_stale_q,
    input logic                                       line_hold,
    input logic                                       record_push,
    input logic        [   ADDR_W-1:0]                record_line,
    input logic                                       record_ready
);

  localparam logic [CHIP_COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [OVERFLOW_W-1:0] OVERFLOW_MAX = '1;
  localparam logic [LOST_COUNT_W-1:0] LOST_MAX = '1;

  // Line address of a record, straight from the rule: bit i comes from the
  // lowest field that selects i
  function automatic logic [ADDR_W-1:0] expected_line(mch_map_cfg_t map, mch_record_t record);
    logic [MAP_FIELDS-1:0] field_bit;
    logic [ADDR_W-1:0] line;
    logic [ADDR_W-1:0] taken;
    field_bit = {
      record.dram.col,
      record.dram.row,
      record.dram.bank,
      record.dram.bg,
      1'(int'(record.subch) % 2),
      1'(int'(record.subch) / 2)
    };
    line = '0;
    taken = '0;
    for (int field = 0; field < MAP_FIELDS; field++) begin
      if (!(field == MAP_CHANNEL && NUM_CHANNELS == 1) && int'(map.sel[field]) < ADDR_W) begin
        if (!taken[map.sel[field]]) begin
          line[map.sel[field]]  = field_bit[field];
          taken[map.sel[field]] = 1'b1;
        end
      end
    end
    return line;
  endfunction

  // In Verilator, $past of a net declared inside a generate block reads that
  // net of another iteration, so every net under $past is indexed at module
  // level.
  logic [NUM_SUBCH-1:0][OVERFLOW_W+1:0] overflow_expected;

  // Input stage
  for (genvar sub = 0; sub < NUM_SUBCH; sub++) begin : g_sub
    event_registered_a :
    assert property (@(posedge clk) disable iff (!rst_n) event_q[sub].valid == $past(
        sub_log_event_i[sub].valid
    ));

    replay_event_registered_a :
    assert property (@(posedge clk) disable iff (!rst_n) replay_event_q[sub].valid == $past(
        sub_log_replay_event_i[sub].valid
    ));

    rh_event_registered_a :
    assert property (@(posedge clk) disable iff (!rst_n) rh_event_q[sub].valid == $past(
        sub_log_rh_event_i[sub].valid
    ));

    // Read event FIFO push
    event_dropped_when_full_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      event_dropped[sub] == (event_q[sub].valid && !event_ready[sub]));

    // Command FIFO pushes, the replay failure on the first port. The FIFO's
    // own checker covers its count, port order and data order.
    cmd_push_ports_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      cmd_push_valid[sub] == {rh_event_q[sub].valid, replay_event_q[sub].valid});

    replay_record_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      replay_event_q[sub].valid |-> cmd_push_record[sub][0].kind == replay_event_q[sub].kind
      && cmd_push_record[sub][0].src == replay_event_q[sub].src
      && int'(cmd_push_record[sub][0].subch) == sub
      && cmd_push_record[sub][0].dram == replay_event_q[sub].dram
      && cmd_push_record[sub][0].chip == replay_event_q[sub].chip
      && cmd_push_record[sub][0].syndrome == replay_event_q[sub].syndrome
      && cmd_push_record[sub][0].host == replay_event_q[sub].host);

    rh_record_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      rh_event_q[sub].valid |-> cmd_push_record[sub][1].kind == rh_event_q[sub].kind
      && cmd_push_record[sub][1].src == rh_event_q[sub].src
      && int'(cmd_push_record[sub][1].subch) == sub
      && cmd_push_record[sub][1].dram == rh_event_q[sub].dram
      && cmd_push_record[sub][1].chip == rh_event_q[sub].chip
      && cmd_push_record[sub][1].syndrome == rh_event_q[sub].syndrome
      && cmd_push_record[sub][1].host == rh_event_q[sub].host);

    cmd_dropped_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      replay_dropped[sub] == (replay_event_q[sub].valid && !cmd_push_ready[sub][0])
      && rh_dropped[sub] == (rh_event_q[sub].valid && !cmd_push_ready[sub][1]));

    replay_kept_over_rh_a :
    assert property (@(posedge clk) disable iff (!rst_n) rh_dropped[sub] |-> !replay_dropped[sub]
                                                    || !replay_event_q[sub].valid);

    cmd_head_kept_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      event_pending[NUM_SUBCH+sub] && !drain_grant[NUM_SUBCH+sub]
      |=> event_pending[NUM_SUBCH+sub] && event_head[NUM_SUBCH+sub] == $past(
        event_head[NUM_SUBCH+sub]
    ));

    // Overflow count, all pushes of the subchannel, saturating
    assign overflow_expected[sub] = (OVERFLOW_W + 2)'(log_regs_overflow_o[sub])
                               + (OVERFLOW_W + 2)'(event_q[sub].valid && !event_ready[sub])
                               + (OVERFLOW_W + 2)'(replay_dropped[sub])
                               + (OVERFLOW_W + 2)'(rh_dropped[sub]);

    overflow_counts_full_pushes_a :
    assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> log_regs_overflow_o[sub] == (
        ($past(
        overflow_expected[sub]
    ) > (OVERFLOW_W + 2)'(OVERFLOW_MAX)) ? OVERFLOW_MAX : OVERFLOW_W'($past(
        overflow_expected[sub]
    ))));

    // Failed-chip mark, from the compare and then registered
    mark_only_without_failed_chip_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      mark_next[sub].valid |-> !regs_log_failed_chip_i[sub].valid);

    mark_at_threshold_a :
    assert property (@(posedge clk) disable iff (!rst_n) mark_next[sub].valid |->
      int'(mark_next[sub].chip) < NUM_CHIPS
      && regs_log_cfg_i.threshold != '0
      && log_regs_chip_errors_o[sub][mark_next[sub].chip] >= regs_log_cfg_i.threshold
      && count_hit_q[sub][mark_next[sub].chip]);

    mark_when_reached_a :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        event_q[sub].valid && event_q[sub].kind == EVT_CORRECTED
            && int'(event_q[sub].chip) < NUM_CHIPS
    ) && regs_log_cfg_i.threshold != '0 && log_regs_chip_errors_o[sub][$past(
        event_q[sub].chip
    )] >= regs_log_cfg_i.threshold &&
        !regs_log_failed_chip_i[sub].valid |-> mark_next[sub].valid && mark_next[sub].chip == $past(
        event_q[sub].chip
    ));

    mark_registered_a :
    assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=>
      log_regs_mark_o[sub].valid == $past(
        mark_next[sub].valid
    ) && (!log_regs_mark_o[sub].valid || log_regs_mark_o[sub].chip == $past(
        mark_next[sub].chip
    )));

    // Per-chip counters
    for (genvar chip = 0; chip < NUM_CHIPS; chip++) begin : g_chip
      count_hit_decode_a :
      assert property (@(posedge clk) disable iff (!rst_n)
        count_hit[sub][chip] == (event_q[sub].valid && event_q[sub].kind == EVT_CORRECTED
                                 && event_q[sub].chip == CHIP_IDX_W'(chip)));

      count_follows_events_a :
      assert property (@(posedge clk) disable iff (!rst_n)
        1'b1 |=> log_regs_chip_errors_o[sub][chip] == ($past(
          regs_log_count_clear_i[sub][chip]
      ) ? CHIP_COUNT_W'($past(
          count_hit[sub][chip]
      )) : ($past(
          count_hit[sub][chip]
      ) && $past(
          log_regs_chip_errors_o[sub][chip]
      ) != COUNT_MAX) ? $past(
          log_regs_chip_errors_o[sub][chip]
      ) + CHIP_COUNT_W'(1) : $past(
          log_regs_chip_errors_o[sub][chip]
      )));
    end
  end

  // Drain
  drain_one_at_a_time_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(drain_grant));

  drain_from_pending_a :
  assert property (@(posedge clk) disable iff (!rst_n) (drain_grant & ~event_pending) == '0);

  drain_whenever_pending_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (event_pending != '0) && !line_hold |-> drain_valid);

  no_drain_while_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) line_hold |-> !drain_valid);

  drain_names_its_subchannel_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    drain_valid |-> (drain_grant[drain_record.subch] || drain_grant[NUM_SUBCH+drain_record.subch]));

  // A row made hot by a scrub's ACT is the one command event of source scrub
  command_fifo_holds_command_events_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (drain_valid && drain_grant[NUM_SUBCH+drain_record.subch])
    |-> (drain_record.src == EVT_SRC_CMD)
        || ((drain_record.src == EVT_SRC_SCRUB) && (drain_record.kind == EVT_ROW_HAMMER)));

  drain_stage_a :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> drain_valid_q == ($past(
      line_hold
  ) || $past(
      drain_valid
  )));

  drain_record_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid |=> drain_record_q == $past(
      drain_record
  ));

  // Line stage. The inverse map is stale in the cycle after a MAP_SEL write
  // or reset, and a record waits there instead of entering the queue.
  map_stale_after_write_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> map_stale_q == $past(
      regs_log_map_write_i
  ));

  line_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n) line_hold == (drain_valid_q && map_stale_q));

  line_hold_keeps_record_a :
  assert property (@(posedge clk) disable iff (!rst_n) line_hold |=> drain_valid_q && $stable(
      drain_record_q
  ));

  record_push_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    record_push == (drain_valid_q && !map_stale_q));

  record_line_a :
  assert property (@(posedge clk) disable iff (!rst_n) record_push |-> record_line == expected_line(
      regs_log_map_i, drain_record_q
  ));

  first_record_out_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    record_push && record_ready && log_regs_record_count_o == '0
    |=> log_regs_record_valid_o && log_regs_record_line_o == $past(
      record_line
  ));

  // Every drained event is stored or counted as lost
  record_added_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    log_regs_record_added_o == (record_push && record_ready));

  lost_counts_full_pushes_a :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> log_regs_lost_o == (($past(
      record_push && !record_ready
  ) && $past(
      log_regs_lost_o
  ) != LOST_MAX) ? $past(
      log_regs_lost_o
  ) + LOST_COUNT_W'(1) : $past(
      log_regs_lost_o
  )));

  // Record queue
  record_count_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    log_regs_record_count_o <= RECORD_COUNT_W'(RECORD_DEPTH));

  record_valid_when_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    log_regs_record_valid_o == (log_regs_record_count_o != '0));

  record_count_follows_a :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> log_regs_record_count_o == $past(
      log_regs_record_count_o
  ) + RECORD_COUNT_W'($past(
      log_regs_record_added_o
  )) - RECORD_COUNT_W'($past(
      regs_log_pop_i && log_regs_record_valid_o
  )));

endmodule

bind mch_error_log mch_error_log_chk #(.NUM_CHANNELS(NUM_CHANNELS)) u_chk (.*);
