// Assertions on the replay window
module mch_phy_window_chk
  import mch_pkg::*;
#(
    parameter int TIME_W       = 9,
    parameter int GAP_W        = 9,
    parameter int RETIRE_LANES = 4
) (
    input logic                              clk,
    input logic                              rst_n,
    input mch_sched_cmd_t [             1:0] seq_window_cmd_i,
    input logic           [             1:0] seq_window_push_i,
    input logic                              seq_window_stop_i,
    input logic                              seq_window_rewind_i,
    input logic           [             1:0] seq_window_take_i,
    input mch_sched_cmd_t [             1:0] window_replay_cmd_o,
    input logic                              window_replay_done_o,
    input logic                              window_sched_stall_o,
    input logic           [RETIRE_LANES-1:0] pop,
    input logic           [             1:0] push_count,
    input logic           [             6:0] count_q,
    input logic           [             2:0] retired_q,
    input logic           [             6:0] fill,
    input logic           [             5:0] head,
    input logic           [             5:0] lane_q              [RETIRE_LANES],
    input logic           [             5:0] tail_q,
    input logic           [             5:0] replay_q,
    input logic                              recovery_retimed
);

  localparam int ENTRIES = 64;
  localparam int CYCLE_W = 16;
  localparam logic [CYCLE_W-1:0] GAP_LIMIT = CYCLE_W'((1 << GAP_W) - 1);

  function automatic logic [CYCLE_W-1:0] saturate(input logic [CYCLE_W-1:0] cycles);
    return (cycles > GAP_LIMIT) ? GAP_LIMIT : cycles;
  endfunction

  // Own record of each entry's first gap and slot, and of the last placement
  logic         [   CYCLE_W-1:0] cycle_q;
  logic         [   CYCLE_W-1:0] last_place_q;
  logic         [   CYCLE_W-1:0] gap_q        [ENTRIES];
  logic         [SLOT_IDX_W-1:0] slot_q       [ENTRIES];
  logic                          column_q     [ENTRIES];
  mch_dfi_cmd_t                  command_q    [ENTRIES];
  logic                          started_q;
  logic                          pushed_swap;
  logic         [           5:0] take_second;

  assign pushed_swap = (seq_window_push_i == 2'b11)
                       && (seq_window_cmd_i[1].slot < seq_window_cmd_i[0].slot);
  assign take_second = replay_q + 6'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q      <= '0;
      last_place_q <= '0;
      started_q    <= 1'b0;
    end else begin
      cycle_q <= cycle_q + CYCLE_W'(1);
      if ((push_count != '0) || seq_window_take_i[0]) begin
        last_place_q <= cycle_q;
      end
      if (seq_window_rewind_i) begin
        started_q <= 1'b0;
      end else if (seq_window_take_i[0]) begin
        started_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_count != '0) begin
      gap_q[tail_q] <= saturate(cycle_q - last_place_q);
      slot_q[tail_q] <= seq_window_cmd_i[pushed_swap?1 : (seq_window_push_i[0]?0 : 1)].slot;
      column_q[tail_q] <= seq_window_cmd_i[pushed_swap ? 1 : (seq_window_push_i[0] ? 0 : 1)].cmd.cmd
                          inside {CMD_RD, CMD_WR};
      command_q[tail_q] <= seq_window_cmd_i[pushed_swap?1 : (seq_window_push_i[0]?0 : 1)].cmd;
    end
    if (push_count == 2'd2) begin
      gap_q[tail_q+6'd1]    <= '0;
      slot_q[tail_q+6'd1]   <= seq_window_cmd_i[pushed_swap ? 0 : 1].slot;
      column_q[tail_q+6'd1] <= seq_window_cmd_i[pushed_swap ? 0 : 1].cmd.cmd inside {CMD_RD, CMD_WR};
      command_q[tail_q+6'd1] <= seq_window_cmd_i[pushed_swap ? 0 : 1].cmd;
    end
  end

  // Fill level
  logic [6:0] pushes_asked;

  assign pushes_asked = 7'(seq_window_push_i[0]) + 7'(seq_window_push_i[1]);

  never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) (fill + pushes_asked) <= 7'(ENTRIES))
  else $error("window of %0d entries asked for %0d pushes", fill, pushes_asked);

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fill == 7'(ENTRIES)) |-> (seq_window_push_i == '0));

  stall_keeps_fill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fill <= 7'd61)
  else $error("window holds %0d entries, above the stall bound of 61", fill);

  retirements_counted_once :
  assert property (@(posedge clk) disable iff (!rst_n) count_q >= 7'(retired_q));

  stall_above_level :
  assert property (@(posedge clk) disable iff (!rst_n) window_sched_stall_o == (fill > 7'd56));

  pushes_valid_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
    (seq_window_push_i[0] |-> seq_window_cmd_i[0].valid)
    and (seq_window_push_i[1] |-> seq_window_cmd_i[1].valid));

  // Retirement
  logic [6:0] popped;
  logic [6:0] columns_popped;

  always_comb begin
    popped         = '0;
    columns_popped = '0;
    for (int i = 0; i < RETIRE_LANES; i++) begin
      popped         = popped + 7'(pop[i]);
      columns_popped = columns_popped + 7'(pop[i] && column_q[head+6'(i)]);
    end
  end

  // Each lane keeps its own copy of the head pointer plus its number
  for (genvar i = 1; i < RETIRE_LANES; i++) begin : g_lane
    lane_follows_head :
    assert property (@(posedge clk) disable iff (!rst_n) lane_q[i] == head + 6'(i));
  end

  one_column_retires :
  assert property (@(posedge clk) disable iff (!rst_n) columns_popped <= 7'd1)
  else $error("%0d column commands retired in one cycle", columns_popped);

  no_retire_when_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) seq_window_stop_i |-> (pop == '0));

  // Pops run from the head without a hole
  pops_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) ((pop + RETIRE_LANES'(1)) & pop) == '0);

  pops_held_entries :
  assert property (@(posedge clk) disable iff (!rst_n) fill >= popped);

  // Own count of the level
  logic [6:0] level_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
    end else begin
      level_q <= level_q + 7'(push_count) - popped;
    end
  end

  fill_follows_level :
  assert property (@(posedge clk) disable iff (!rst_n) fill == level_q)
  else $error("window fill %0d, but %0d entries were pushed and not retired", fill, level_q);

  // Replay keeps the slots and the spacing of the first placement
  replay_only_when_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_window_take_i[0] |-> seq_window_stop_i && (push_count == '0) && !window_replay_done_o);

  replay_takes_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) seq_window_take_i[1] |-> seq_window_take_i[0]);

  // After a timing write the recovery waits for the guard instead, which its
  // own checker asserts
  replay_keeps_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    (seq_window_take_i[0] && started_q && !recovery_retimed) |-> (saturate(
      cycle_q - last_place_q
  ) == gap_q[replay_q]))
  else
    $error(
        "replayed entry %0d driven %0d cycles after its predecessor, first gap %0d",
        replay_q,
        cycle_q - last_place_q,
        gap_q[replay_q]
    );

  replay_pairs_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_window_take_i[1] |-> (gap_q[take_second] == '0))
  else $error("replayed entry %0d shares a cycle it did not share before", take_second);

  replay_keeps_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_window_take_i[0] |-> (window_replay_cmd_o[0].slot == slot_q[replay_q])
                             && (!seq_window_take_i[1]
                                 || (window_replay_cmd_o[1].slot == slot_q[take_second])));

  // The read-ahead copies must match the entries at the pointer
  function automatic logic same_command(input mch_dfi_cmd_t replayed, input mch_dfi_cmd_t pushed);
    logic same;
    same = (replayed.cmd == pushed.cmd) && (replayed.bg == pushed.bg)
           && (replayed.bank == pushed.bank);
    unique case (pushed.cmd)
      CMD_ACT: same = same && (replayed.row == pushed.row);
      CMD_RD, CMD_WR: same = same && (replayed.col == pushed.col);
      CMD_MRW:
      same = same && (replayed.mr_addr == pushed.mr_addr) && (replayed.mr_op == pushed.mr_op);
      default: ;
    endcase
    return same;
  endfunction

  replay_keeps_command :
  assert property (@(posedge clk) disable iff (!rst_n) seq_window_take_i[0] |-> same_command(
      window_replay_cmd_o[0].cmd, command_q[replay_q]
  ) && (!seq_window_take_i[1] || same_command(
      window_replay_cmd_o[1].cmd, command_q[take_second]
  )))
  else $error("replayed entry %0d is not the command pushed there", replay_q);

  no_take_before_reload :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_window_rewind_i |=> !seq_window_take_i[0]);

endmodule

bind mch_phy_window mch_phy_window_chk #(
    .TIME_W      (TIME_W),
    .GAP_W       (GAP_W),
    .RETIRE_LANES(RETIRE_LANES)
) u_chk (
    .recovery_retimed(u_recovery.retimed_q),
    .*
);
