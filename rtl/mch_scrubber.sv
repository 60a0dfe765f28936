// Patrol scrubber of one subchannel. A scrub falls due every period, and we
// put the next line of the walk into the write queue's scrub entry, as a
// partial write with an empty mask, once it is due and the previous scrub has
// ended. A placed scrub counts as aged in the write queue. A scrub still
// unplaced when the next one falls due is late, and until it is placed the
// arbiter grants nothing to the subchannel. A corrected line goes
// through the merge unit into the scrub entry's buffer line before the queue
// is told to write it back. Any other line ends the scrub unwritten.
module mch_scrubber
  import mch_pkg::*;
#(
    parameter int QUEUE_DEPTH = 32
) (
    input logic clk,
    input logic rst_n,

    input mch_scrub_cfg_t regs_scrub_cfg_i,
    input logic           phy_scrub_init_done_i,
    input logic           phy_scrub_failed_i,

    // Write queue
    output logic           scrub_queue_insert_valid_o,
    output mch_dram_addr_t scrub_queue_insert_addr_o,
    input  logic           queue_scrub_insert_ready_i,
    output logic           scrub_queue_result_valid_o,
    output logic           scrub_queue_result_write_back_o,
    input  logic           queue_scrub_done_valid_i,
    output logic           scrub_queue_late_o,

    // Arbiter
    output logic scrub_arb_block_o,

    // Read and write paths
    input logic            rdp_scrub_result_valid_i,
    input logic            rdp_scrub_result_corrected_i,
    input mch_merge_done_t wrp_scrub_merge_done_i,

    output logic scrub_regs_done_o
);

  localparam int SCRUB = QUEUE_DEPTH - 1;
  localparam int INDEX_W = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1;

  logic                      busy_q;
  logic                      write_back_wait_q;
  logic [SCRUB_PERIOD_W-1:0] period_count_q;
  logic [               1:0] due_count_q;
  logic [               1:0] due_count_next;
  logic                      running;
  logic                      tick;
  logic                      late;
  logic                      walk_started_q;
  logic [         COL_W-1:0] col_q;
  logic [          BG_W-1:0] bg_q;
  logic [        BANK_W-1:0] bank_q;
  logic [         ROW_W-1:0] row_q;
  logic [         ROW_W-1:0] row;
  logic                      row_below_first;
  logic                      insert_accept;
  logic                      written;
  logic                      result_valid_q;
  logic                      result_write_back_q;
  logic                      unused_merge_fields;

  // Period ticks
  assign running = regs_scrub_cfg_i.enable && phy_scrub_init_done_i && !phy_scrub_failed_i;
  assign tick = running && (period_count_q == '0);

  // The counter runs from tick to tick, not from one start to the next, so a
  // scrub that started late does not push back the ones after it. A period of
  // 0 is taken as 1.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_count_q <= '0;
    end else if (tick) begin
      period_count_q <= (regs_scrub_cfg_i.period == '0) ? '0 :
          regs_scrub_cfg_i.period - SCRUB_PERIOD_W'(1);
    end else if (period_count_q != '0) begin
      period_count_q <= period_count_q - SCRUB_PERIOD_W'(1);
    end
  end

  // Scrubs due and not yet ended, the one in progress included. A tick that
  // finds two due is skipped. Clearing the enable drops a scrub that is due
  // but not placed, and a scrub in progress keeps its count until it ends.
  always_comb begin
    due_count_next = due_count_q;
    if (!running) begin
      if (!busy_q) begin
        due_count_next = '0;
      end else if (queue_scrub_done_valid_i) begin
        due_count_next = due_count_q - 2'd1;
      end
    end else if (tick && !queue_scrub_done_valid_i && (due_count_q != 2'd2)) begin
      due_count_next = due_count_q + 2'd1;
    end else if (!tick && queue_scrub_done_valid_i) begin
      due_count_next = due_count_q - 2'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_count_q <= '0;
    end else if (due_count_next != due_count_q) begin
      due_count_q <= due_count_next;
    end
  end

  // The oldest scrub has seen the next one fall due, so it has waited a full
  // period. It stays late until it ends.
  assign late = (due_count_q == 2'd2);

  // Every placed scrub goes ahead of host requests in the queue. Aged only
  // once late, a scrub under load finished near the next due point, and the
  // count per window then swung by one.
  assign scrub_queue_late_o = busy_q;

  // The block is worked out from running every cycle and never held. A scrub
  // dropped on disable, or refused by a failed subchannel, is never placed,
  // and a block that outlived it would starve the subchannel.
  assign scrub_arb_block_o = running && late && !busy_q;

  // Insert
  assign scrub_queue_insert_valid_o = running && !busy_q && (due_count_q != '0);
  assign insert_accept = scrub_queue_insert_valid_o && queue_scrub_insert_ready_i;

  // The walk starts at the first row, which is a register, so the row flops
  // only take over after the first scrub.
  assign row = walk_started_q ? row_q : regs_scrub_cfg_i.row_first;
  assign scrub_queue_insert_addr_o = '{bg: bg_q, bank: bank_q, row: row, col: col_q};

  // A row left below FIRST by a SCRUB_ROWS write must step to FIRST, not to
  // the next row, which may still lie below the range.
  assign row_below_first = (row < regs_scrub_cfg_i.row_first);

  // Walk, column fastest, then bank group, bank and row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_started_q <= 1'b0;
      col_q          <= '0;
      bg_q           <= '0;
      bank_q         <= '0;
      row_q          <= '0;
    end else if (insert_accept) begin
      walk_started_q <= 1'b1;
      col_q          <= col_q + COL_W'(1);
      row_q          <= row;
      if (col_q == '1) begin
        bg_q <= bg_q + BG_W'(1);
        if (bg_q == '1) begin
          bank_q <= bank_q + BANK_W'(1);
          if (bank_q == '1) begin
            row_q <= (row >= regs_scrub_cfg_i.row_last) ? regs_scrub_cfg_i.row_first :
                row_below_first ? regs_scrub_cfg_i.row_first : row + ROW_W'(1);
          end
        end
      end
    end
  end

  // One scrub at a time, from its insert until the queue reports it done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (insert_accept || queue_scrub_done_valid_i) begin
      busy_q <= insert_accept;
    end
  end

  // Outcome. A corrected line is written back once it sits in the buffer.
  assign written = wrp_scrub_merge_done_i.valid && !wrp_scrub_merge_done_i.src_is_buffer
      && (wrp_scrub_merge_done_i.dst_index[INDEX_W-1:0] == INDEX_W'(SCRUB));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_back_wait_q <= 1'b0;
    end else if (rdp_scrub_result_valid_i || written) begin
      write_back_wait_q <= rdp_scrub_result_valid_i && rdp_scrub_result_corrected_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q      <= 1'b0;
      result_write_back_q <= 1'b0;
    end else begin
      result_valid_q <= (rdp_scrub_result_valid_i && !rdp_scrub_result_corrected_i)
          || (write_back_wait_q && written);
      result_write_back_q <= write_back_wait_q && written;
    end
  end

  assign scrub_queue_result_valid_o = result_valid_q;
  assign scrub_queue_result_write_back_o = result_write_back_q;

  assign scrub_regs_done_o = queue_scrub_done_valid_i;

  assign unused_merge_fields = ^{wrp_scrub_merge_done_i.src_index, wrp_scrub_merge_done_i.poisoned};

endmodule
