// Replay window of one subchannel. Every command of normal traffic and the
// closing PREab of a recovery enter a FIFO in DRAM order, with the gap to the
// entry before it and the cycle in which it was last placed. Up to
// RETIRE_LANES entries retire in order each cycle once they have been on the
// DFI for the window, at most one of them a column command, and a RD also
// waits until its burst is whole. A recovery walks the unretired entries
// from the head with a replay pointer.
module mch_phy_window
  import mch_pkg::*;
#(
    parameter int TIME_W       = 9,
    parameter int GAP_W        = 9,
    parameter int RETIRE_LANES = 4
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic           [          7:0]             regs_window_cycles_i,
    input mch_sched_cmd_t [          1:0]             seq_window_cmd_i,
    input logic           [          1:0]             seq_window_push_i,
    input logic           [          1:0][HOST_W-1:0] seq_window_host_i,
    input logic                                       seq_window_stop_i,
    input logic                                       seq_window_rewind_i,
    input logic           [          1:0]             seq_window_take_i,
    input logic                                       seq_window_close_i,
    input logic           [RET_SLOTS-1:0]             seq_window_whole_i,
    input logic                                       seq_window_finish_i,
    input logic           [RET_IDX_W-1:0]             seq_window_finish_slot_i,
    input logic           [RET_SLOTS-1:0]             seq_window_lost_i,

    output mch_sched_cmd_t [1:0]             window_replay_cmd_o,
    output logic           [1:0][HOST_W-1:0] window_replay_host_o,
    output logic                             window_replay_due_o,
    output logic                             window_replay_pair_o,
    output logic                             window_replay_done_o,
    output logic           [1:0]             window_replay_close_o,

    output logic         [RETIRE_LANES-1:0]             window_head_valid_o,
    output mch_dfi_cmd_t [RETIRE_LANES-1:0]             window_head_cmd_o,
    output logic         [RETIRE_LANES-1:0][HOST_W-1:0] window_head_host_o,
    output mch_dfi_cmd_t                                window_oldest_cmd_o,
    output logic                                        window_column_retired_o,
    output logic         [                         6:0] window_recovery_count_o,
    output logic         [ $clog2(RETIRE_LANES+1)-1:0] window_recovery_retired_o,

    output mch_retire_t window_queue_retire_o,
    output logic        window_sched_stall_o,
    output logic        window_seq_overflow_o
);

  // Normal traffic stalls above STALL_LEVEL entries. It can still add the two
  // commands that crossed the level and the two in the scheduler's last
  // stage, and a recovery adds one closing PREab, so 61 of 64 are used.
  localparam int ENTRIES = 64;
  localparam int STALL_LEVEL = 56;
  localparam int POINTER_W = $clog2(ENTRIES);
  localparam int RETIRED_W = $clog2(RETIRE_LANES + 1);
  localparam logic [GAP_W-1:0] GAP_MAX = '1;

  typedef struct packed {
    mch_cmd_e          cmd;
    logic [RANK_W-1:0] rank;
    logic [BG_W-1:0]   bg;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  field;  // ACT row, RD or WR column, MRW address and operand
  } window_command_t;

  typedef struct packed {
    window_command_t       command;
    mch_cmd_src_e          src;
    logic [QIDX_W-1:0]     index;
    logic [RET_IDX_W-1:0]  ret_slot;
    logic [SLOT_IDX_W-1:0] slot;
    logic [GAP_W-1:0]      gap;
    logic [HOST_W-1:0]     host;
    logic                  close;
  } window_entry_t;

  window_entry_t                 entry_q       [ENTRIES];
  logic          [   TIME_W-1:0] age_q         [ENTRIES];
  logic          [POINTER_W-1:0] head;
  logic          [POINTER_W-1:0] tail_q;
  logic          [  POINTER_W:0] count_q;
  logic          [RETIRED_W-1:0] retired_q;
  logic          [  POINTER_W:0] fill;
  logic          [POINTER_W-1:0] replay_q;
  logic          [  POINTER_W:0] replay_left_q;
  logic          [    GAP_W-1:0] since_q;
  mch_retire_t                   retire_q;

  function automatic window_command_t pack_command(input mch_dfi_cmd_t command);
    window_command_t packed_command;
    packed_command = '{
        cmd: command.cmd,
        rank: command.rank,
        bg: command.bg,
        bank: command.bank,
        field: command.row
    };
    unique case (command.cmd)
      CMD_RD, CMD_WR: packed_command.field = ROW_W'(command.col);
      CMD_MRW:        packed_command.field = {command.mr_addr, command.mr_op};
      default:        ;
    endcase
    return packed_command;
  endfunction

  function automatic mch_dfi_cmd_t unpack_command(input window_command_t packed_command);
    mch_dfi_cmd_t command;
    command      = '0;
    command.cmd  = packed_command.cmd;
    command.rank = packed_command.rank;
    command.bg   = packed_command.bg;
    command.bank = packed_command.bank;
    unique case (packed_command.cmd)
      CMD_ACT:        command.row = packed_command.field;
      CMD_RD, CMD_WR: command.col = packed_command.field[COL_W-1:0];
      CMD_MRW:        {command.mr_addr, command.mr_op} = packed_command.field;
      default:        ;
    endcase
    return command;
  endfunction

  function automatic logic column(input mch_cmd_e command);
    return command inside {CMD_RD, CMD_WR};
  endfunction

  // Push in slot order, so the FIFO follows DRAM time
  logic          [             1:0] kept;
  logic                             swap;
  window_entry_t                    first_entry;
  window_entry_t                    second_entry;
  logic          [             1:0] push_count;
  logic          [             1:0] push_space;
  logic          [     POINTER_W:0] free_entries;
  logic          [RETIRE_LANES-1:0] pop;

  // A push comes only with a valid lane, so the lane's valid bit, which a
  // replay decides late, stays off the write enables
  assign kept = seq_window_push_i;
  assign swap = (kept == 2'b11) ? (seq_window_cmd_i[1].slot < seq_window_cmd_i[0].slot) : kept[1];

  assign first_entry = '{
          command: pack_command(seq_window_cmd_i[swap].cmd),
          src: seq_window_cmd_i[swap].src,
          index: seq_window_cmd_i[swap].index,
          ret_slot: seq_window_cmd_i[swap].ret_slot,
          slot: seq_window_cmd_i[swap].slot,
          gap: since_q,
          host: seq_window_host_i[swap],
          close: seq_window_close_i && !swap
      };
  assign second_entry = '{
          command: pack_command(seq_window_cmd_i[!swap].cmd),
          src: seq_window_cmd_i[!swap].src,
          index: seq_window_cmd_i[!swap].index,
          ret_slot: seq_window_cmd_i[!swap].ret_slot,
          slot: seq_window_cmd_i[!swap].slot,
          gap: '0,
          host: seq_window_host_i[!swap],
          close: seq_window_close_i && swap
      };

  // Fill level. The count holds the level before the previous cycle's
  // retirements, which sit in their own register, so the late retirement
  // decision (lost beats, the PHY's valid bits) never reaches an adder.
  assign fill = count_q - (POINTER_W + 1)'(retired_q);

  // A push that finds the FIFO full is dropped and reported. Places freed by
  // this cycle's retirements are not counted, which keeps the retirement
  // logic off the write enables and costs nothing below the 55 entries used.
  assign free_entries = (POINTER_W + 1)'(ENTRIES) - fill;
  assign push_space = (free_entries >= (POINTER_W + 1)'(2)) ? 2'd2 : free_entries[1:0];
  assign push_count   = ((2'(kept[0]) + 2'(kept[1])) > push_space) ?
                        push_space : 2'(kept[0]) + 2'(kept[1]);

  always_ff @(posedge clk) begin
    if (push_count != '0) begin
      entry_q[tail_q] <= first_entry;
    end
    if (push_count == 2'd2) begin
      entry_q[tail_q+POINTER_W'(1)] <= second_entry;
    end
  end

  // Age of every entry, in cycles since it was last placed, so that the
  // retirement compares without a subtraction. It wraps like a difference of
  // cycle counts would, far beyond any window.
  logic [ENTRIES-1:0] placed;

  always_comb begin
    placed = '0;
    if (push_count != '0) begin
      placed[tail_q] = 1'b1;
    end else if (seq_window_take_i[0]) begin
      placed[replay_q] = 1'b1;
    end
    if (push_count == 2'd2) begin
      placed[tail_q+POINTER_W'(1)] = 1'b1;
    end else if (seq_window_take_i[1]) begin
      placed[replay_q+POINTER_W'(1)] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < ENTRIES; k++) begin
      if (placed[k]) begin
        age_q[k] <= TIME_W'(1);
      end else begin
        age_q[k] <= age_q[k] + TIME_W'(1);
      end
    end
  end

  // Cycles since the last entry was placed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q <= GAP_MAX;
    end else if ((push_count != '0) || seq_window_take_i[0]) begin
      since_q <= GAP_W'(1);
    end else if (since_q != GAP_MAX) begin
      since_q <= since_q + GAP_W'(1);
    end
  end

  // Retirement. An entry was placed the cycle before it was driven and the
  // retirement is registered, so an age of W cycles here reports it W cycles
  // after it was driven. A second column command waits for the next cycle,
  // and so does everything behind it. Every entry's flags are made at once
  // from flops, and each lane only selects them through its own registered
  // pointer. The burst cut in this cycle is known from a flop, but whether it
  // is whole comes late from the beat inputs, so the run is made both ways
  // and that flag only picks one at the end.
  logic          [     ENTRIES-1:0] entry_due;
  logic          [     ENTRIES-1:0] entry_ready;
  logic          [     ENTRIES-1:0] entry_finishing;
  logic          [     ENTRIES-1:0] entry_column;
  logic          [   POINTER_W-1:0] lane_q          [RETIRE_LANES];
  window_entry_t                    head_entry      [RETIRE_LANES];
  logic          [RETIRE_LANES-1:0] head_ready;
  logic          [RETIRE_LANES-1:0] head_finishing;
  logic          [RETIRE_LANES-1:0] head_column;
  logic          [RETIRE_LANES-1:0] run_waiting;
  logic          [RETIRE_LANES-1:0] run_finishing;
  logic          [RETIRE_LANES-1:0] retire_run;

  for (genvar k = 0; k < ENTRIES; k++) begin : g_age
    assign entry_due[k] = age_q[k] >= TIME_W'(regs_window_cycles_i);
  end

  // A RD also needs its whole burst, and one that lost beats stays until its
  // replay, holding up everything behind it
  for (genvar k = 0; k < ENTRIES; k++) begin : g_entry_ready
    logic read;
    logic intact;
    logic burst_done;

    assign read = (entry_q[k].command.cmd == CMD_RD);
    assign intact = !seq_window_lost_i[entry_q[k].ret_slot];
    assign burst_done = !read || (intact && seq_window_whole_i[entry_q[k].ret_slot]);
    assign entry_ready[k] = entry_due[k] && burst_done;
    assign entry_finishing[k] = entry_due[k] && read && intact
                                && (entry_q[k].ret_slot == seq_window_finish_slot_i);
    assign entry_column[k] = column(entry_q[k].command.cmd);
  end

  // Whether a lane holds an entry is compared for every retirement count of
  // the previous cycle and picked by it, so the subtraction for the fill
  // level stays out of the retirement path
  for (genvar i = 0; i < RETIRE_LANES; i++) begin : g_head
    logic [2**RETIRED_W-1:0] held_after;
    logic                    held;

    for (genvar r = 0; r < 2 ** RETIRED_W; r++) begin : g_retired
      assign held_after[r] = count_q > (POINTER_W + 1)'(i + r);
    end

    assign held              = held_after[retired_q];
    assign head_entry[i]     = entry_q[lane_q[i]];
    assign head_column[i]    = entry_column[lane_q[i]];
    assign head_ready[i]     = held && entry_ready[lane_q[i]];
    assign head_finishing[i] = held && (entry_ready[lane_q[i]] || entry_finishing[lane_q[i]]);
  end

  function automatic logic [RETIRE_LANES-1:0] run_of(input logic [RETIRE_LANES-1:0] due,
                                                     input logic [RETIRE_LANES-1:0] columns);
    logic [RETIRE_LANES-1:0] run;
    logic                    open;
    logic                    column_seen;
    open        = 1'b1;
    column_seen = 1'b0;
    for (int i = 0; i < RETIRE_LANES; i++) begin
      open        = open && due[i] && !(column_seen && columns[i]);
      run[i]      = open;
      column_seen = column_seen || columns[i];
    end
    return run;
  endfunction

  assign run_waiting   = run_of(head_ready, head_column);
  assign run_finishing = run_of(head_finishing, head_column);
  assign retire_run    = seq_window_finish_i ? run_finishing : run_waiting;

  // The stop comes late from the alert pin, so it only masks the run at the
  // end
  assign pop = seq_window_stop_i ? '0 : retire_run;

  // Head lanes. The run is a prefix of the lanes, so every outcome is made
  // from flops beforehand and the run only picks one. Both runs pick theirs,
  // and the whole flag chooses between the two picks.
  logic [POINTER_W-1:0] lane_waiting  [RETIRE_LANES];
  logic [POINTER_W-1:0] lane_finishing[RETIRE_LANES];
  logic [POINTER_W-1:0] lane_next     [RETIRE_LANES];
  logic [RETIRED_W-1:0] retired_next;

  always_comb begin
    for (int i = 0; i < RETIRE_LANES; i++) begin
      lane_waiting[i]   = lane_q[i];
      lane_finishing[i] = lane_q[i];
    end
    for (int run = 1; run <= RETIRE_LANES; run++) begin
      if (run_waiting[run-1]) begin
        for (int i = 0; i < RETIRE_LANES; i++) begin
          lane_waiting[i] = lane_q[0] + POINTER_W'(run + i);
        end
      end
      if (run_finishing[run-1]) begin
        for (int i = 0; i < RETIRE_LANES; i++) begin
          lane_finishing[i] = lane_q[0] + POINTER_W'(run + i);
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < RETIRE_LANES; i++) begin
      lane_next[i] = seq_window_finish_i ? lane_finishing[i] : lane_waiting[i];
    end
  end

  // Entries retired this cycle
  always_comb begin
    retired_next = '0;
    for (int run = 1; run <= RETIRE_LANES; run++) begin
      if (pop[run-1]) begin
        retired_next = RETIRED_W'(run);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < RETIRE_LANES; i++) begin
        lane_q[i] <= POINTER_W'(i);
      end
      tail_q    <= '0;
      count_q   <= '0;
      retired_q <= '0;
    end else begin
      if (pop[0]) begin
        lane_q <= lane_next;
      end
      if (push_count != '0) begin
        tail_q <= tail_q + POINTER_W'(push_count);
      end
      if ((retired_q != '0) || (push_count != '0)) begin
        count_q <= fill + (POINTER_W + 1)'(push_count);
      end
      if (pop[0] || (retired_q != '0)) begin
        retired_q <= retired_next;
      end
    end
  end

  assign head = lane_q[0];

  // The column command of the cycle, if any, goes to the queues. Only the
  // first column lane can retire, so the fields are taken from it whether or
  // not it does.
  logic                            column_pop;
  logic         [RETIRE_LANES-1:0] column_lanes;
  mch_cmd_src_e                    retired_src;
  logic         [      QIDX_W-1:0] retired_index;
  logic         [   RET_IDX_W-1:0] retired_ret_slot;

  assign column_lanes = pop & head_column;
  assign column_pop   = |column_lanes;

  always_comb begin
    logic found;
    found            = 1'b0;
    retired_src      = head_entry[0].src;
    retired_index    = head_entry[0].index;
    retired_ret_slot = head_entry[0].ret_slot;
    for (int i = 0; i < RETIRE_LANES; i++) begin
      if (head_column[i] && !found) begin
        retired_src      = head_entry[i].src;
        retired_index    = head_entry[i].index;
        retired_ret_slot = head_entry[i].ret_slot;
      end
      found = found || head_column[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_q <= '0;
    end else begin
      retire_q.valid <= column_pop;
      if (pop[0]) begin
        retire_q.src      <= retired_src;
        retire_q.index    <= retired_index;
        retire_q.ret_slot <= retired_ret_slot;
      end
    end
  end

  for (genvar i = 0; i < RETIRE_LANES; i++) begin : g_retired
    assign window_head_cmd_o[i]  = unpack_command(head_entry[i].command);
    assign window_head_host_o[i] = head_entry[i].host;
  end

  assign window_head_valid_o = pop;
  assign window_column_retired_o = column_pop;
  assign window_oldest_cmd_o = (fill != '0) ? window_head_cmd_o[0] : '0;

  // Replay pointer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_q      <= '0;
      replay_left_q <= '0;
    end else if (seq_window_rewind_i) begin
      replay_q      <= head;
      replay_left_q <= fill;
    end else if (seq_window_take_i[0]) begin
      replay_q <= replay_q + POINTER_W'(1) + POINTER_W'(seq_window_take_i[1]);
      replay_left_q <= replay_left_q - (POINTER_W + 1)'(1) - (POINTER_W + 1)'(seq_window_take_i[1]);
    end
  end

  // Replay entries, read ahead. The two entries at the pointer sit in
  // registers, so a replay decision starts from flops instead of the 64-way
  // read. They are loaded in the cycle after a rewind, which is safe because
  // the recovery takes nothing before the cycle after that, and each take
  // shifts them and reads the next ones. Nothing is pushed during a replay,
  // so the read-ahead copies cannot go stale.
  logic                          reload_q;
  window_entry_t                 replay_entry_q[2];
  logic          [POINTER_W-1:0] fetch_where   [2];
  window_entry_t                 fetch_entry   [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reload_q <= 1'b0;
    end else if (seq_window_rewind_i || reload_q) begin
      reload_q <= seq_window_rewind_i;
    end
  end

  for (genvar i = 0; i < 2; i++) begin : g_fetch
    assign fetch_where[i] = replay_q + (reload_q ? POINTER_W'(i) : POINTER_W'(i + 2));
    assign fetch_entry[i] = entry_q[fetch_where[i]];
  end

  always_ff @(posedge clk) begin
    if (reload_q || seq_window_take_i[1]) begin
      replay_entry_q[0] <= fetch_entry[0];
      replay_entry_q[1] <= fetch_entry[1];
    end else if (seq_window_take_i[0]) begin
      replay_entry_q[0] <= replay_entry_q[1];
      replay_entry_q[1] <= fetch_entry[0];
    end
  end

  for (genvar i = 0; i < 2; i++) begin : g_replay
    assign window_replay_cmd_o[i] = '{
            valid: replay_left_q > (POINTER_W + 1)'(i),
            slot: replay_entry_q[i].slot,
            cmd: unpack_command(replay_entry_q[i].command),
            src: replay_entry_q[i].src,
            index: replay_entry_q[i].index,
            ret_slot: replay_entry_q[i].ret_slot,
            host: replay_entry_q[i].host
        };
    assign window_replay_host_o[i] = replay_entry_q[i].host;
    assign window_replay_close_o[i] = replay_entry_q[i].close;
  end

  // The gap compare for the next cycle is made now, for each way that the
  // count and the first read-ahead entry can change, so that the replay
  // decision starts from a flag
  logic [GAP_W-1:0] since_next;
  logic             gap_met_q;
  logic             gap_met_next;

  assign since_next = (since_q != GAP_MAX) ? since_q + GAP_W'(1) : GAP_MAX;

  always_comb begin
    if (reload_q || seq_window_take_i[1]) begin
      gap_met_next = ((push_count != '0) || seq_window_take_i[0]) ?
          (fetch_entry[0].gap == GAP_W'(1)) : (fetch_entry[0].gap == since_next);
    end else if (seq_window_take_i[0]) begin
      gap_met_next = (replay_entry_q[1].gap == GAP_W'(1));
    end else if (push_count != '0) begin
      gap_met_next = (replay_entry_q[0].gap == GAP_W'(1));
    end else begin
      gap_met_next = (replay_entry_q[0].gap == since_next);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_met_q <= 1'b0;
    end else begin
      gap_met_q <= gap_met_next;
    end
  end

  assign window_replay_due_o = (replay_left_q != '0) && gap_met_q;
  assign window_replay_pair_o = (replay_left_q > (POINTER_W + 1)'(1))
                                && (replay_entry_q[1].gap == '0);
  assign window_replay_done_o = (replay_left_q == '0);

  // The stall flag is picked the same way as the lanes' held flags, to keep
  // the subtraction off the scheduler's drop path
  logic [2**RETIRED_W-1:0] stall_after;

  for (genvar r = 0; r < 2 ** RETIRED_W; r++) begin : g_stall
    assign stall_after[r] = count_q > (POINTER_W + 1)'(STALL_LEVEL + r);
  end

  assign window_queue_retire_o = retire_q;
  assign window_sched_stall_o = stall_after[retired_q];
  assign window_recovery_count_o = count_q;
  assign window_recovery_retired_o = retired_q;
  assign window_seq_overflow_o = (2'(kept[0]) + 2'(kept[1])) != push_count;

endmodule
