// Replay window. Column, refresh, RFM and mode-register commands enter a FIFO
// in DRAM order with the cycle they were placed, and leave it, one per cycle
// and in order, once they have been on the DFI for the replay window. Only
// RD and WR report a retirement. Entries hold the whole command so that they
// can be driven again.
module mch_phy_window
  import mch_pkg::*;
#(
    parameter int TIME_W = 9
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic           [       7:0] regs_window_cycles_i,
    input  logic           [TIME_W-1:0] seq_window_now_i,
    input  mch_sched_cmd_t [       1:0] seq_window_cmd_i,
    output mch_retire_t                 window_queue_retire_o,
    output logic                        window_seq_overflow_o
);

  // Unretired RDs are bounded by the return slots and WRs by the write
  // queue, which leaves 16 places for REF, RFM and MRW
  localparam int ENTRIES = 64;
  localparam int POINTER_W = $clog2(ENTRIES);

  typedef struct packed {
    mch_dfi_cmd_t         cmd;
    mch_cmd_src_e         src;
    logic [QIDX_W-1:0]    index;
    logic [RET_IDX_W-1:0] ret_slot;
  } window_entry_t;

  window_entry_t                 entry_q       [ENTRIES];
  logic          [   TIME_W-1:0] placed_cycle_q[ENTRIES];
  logic          [POINTER_W-1:0] head_q;
  logic          [POINTER_W-1:0] tail_q;
  logic          [  POINTER_W:0] count_q;

  logic          [          1:0] kept;
  logic                          swap;
  window_entry_t                 first_entry;
  window_entry_t                 second_entry;
  logic          [          1:0] push_count;
  logic          [          1:0] push_space;
  logic          [  POINTER_W:0] free_entries;
  logic                          pop;
  logic          [   TIME_W-1:0] head_age;
  window_entry_t                 head_entry;
  mch_retire_t                   retire_q;

  function automatic logic keep_command(input logic valid, input mch_cmd_e command);
    unique case (command)
      CMD_RD, CMD_WR, CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB, CMD_MRW: return valid;
      default: return 1'b0;
    endcase
  endfunction

  // Push in slot order, so the FIFO follows DRAM time
  for (genvar i = 0; i < 2; i++) begin : g_kept
    assign kept[i] = keep_command(seq_window_cmd_i[i].valid, seq_window_cmd_i[i].cmd.cmd);
  end

  assign swap = (kept == 2'b11) ? (seq_window_cmd_i[1].slot < seq_window_cmd_i[0].slot) : kept[1];

  assign first_entry = '{
          cmd: seq_window_cmd_i[swap].cmd,
          src: seq_window_cmd_i[swap].src,
          index: seq_window_cmd_i[swap].index,
          ret_slot: seq_window_cmd_i[swap].ret_slot
      };
  assign second_entry = '{
          cmd: seq_window_cmd_i[!swap].cmd,
          src: seq_window_cmd_i[!swap].src,
          index: seq_window_cmd_i[!swap].index,
          ret_slot: seq_window_cmd_i[!swap].ret_slot
      };

  // A push that finds the FIFO full is dropped and reported
  assign free_entries = (POINTER_W + 1)'(ENTRIES) - count_q + (POINTER_W + 1)'(pop);
  assign push_space = (free_entries >= (POINTER_W + 1)'(2)) ? 2'd2 : free_entries[1:0];
  assign push_count   = ((2'(kept[0]) + 2'(kept[1])) > push_space) ?
                        push_space : 2'(kept[0]) + 2'(kept[1]);

  always_ff @(posedge clk) begin
    if (push_count != '0) begin
      entry_q[tail_q]        <= first_entry;
      placed_cycle_q[tail_q] <= seq_window_now_i;
    end
    if (push_count == 2'd2) begin
      entry_q[tail_q+POINTER_W'(1)]        <= second_entry;
      placed_cycle_q[tail_q+POINTER_W'(1)] <= seq_window_now_i;
    end
  end

  // Retire the head once it has been on the DFI for the window. It was
  // placed the cycle before it was driven, and the retirement is registered,
  // so an age of W cycles here reports it W cycles after it was driven.
  assign head_entry = entry_q[head_q];
  assign head_age   = seq_window_now_i - placed_cycle_q[head_q];
  assign pop        = (count_q != '0) && (head_age >= TIME_W'(regs_window_cycles_i));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (pop) begin
        head_q <= head_q + POINTER_W'(1);
      end
      if (push_count != '0) begin
        tail_q <= tail_q + POINTER_W'(push_count);
      end
      if (pop || (push_count != '0)) begin
        count_q <= count_q + (POINTER_W + 1)'(push_count) - (POINTER_W + 1)'(pop);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_q <= '0;
    end else begin
      retire_q.valid    <= pop && (head_entry.cmd.cmd inside {CMD_RD, CMD_WR});
      retire_q.src      <= head_entry.src;
      retire_q.index    <= head_entry.index;
      retire_q.ret_slot <= head_entry.ret_slot;
    end
  end

  assign window_queue_retire_o = retire_q;
  assign window_seq_overflow_o = (2'(kept[0]) + 2'(kept[1])) != push_count;

endmodule
