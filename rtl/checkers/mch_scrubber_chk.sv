// Checker for mch_scrubber
module mch_scrubber_chk
  import mch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input mch_scrub_cfg_t regs_scrub_cfg_i,
    input logic           phy_scrub_init_done_i,
    input logic           phy_scrub_failed_i,

    input logic                        scrub_queue_insert_valid_o,
    input mch_dram_addr_t              scrub_queue_insert_addr_o,
    input logic                        queue_scrub_insert_ready_i,
    input logic                        scrub_queue_result_valid_o,
    input logic                        scrub_queue_result_write_back_o,
    input logic                        queue_scrub_done_valid_i,
    input logic                        scrub_queue_late_o,
    input logic                        scrub_arb_block_o,
    input logic                        rdp_scrub_result_valid_i,
    input logic                        written,
    input logic                        insert_accept,
    input logic                        walk_started_q,
    input logic           [ COL_W-1:0] col_q,
    input logic           [  BG_W-1:0] bg_q,
    input logic           [BANK_W-1:0] bank_q,
    input logic           [ ROW_W-1:0] row_q,

    input logic                      busy_q,
    input logic                      write_back_wait_q,
    input logic [SCRUB_PERIOD_W-1:0] period_count_q,
    input logic [               1:0] due_count_q,
    input logic                      tick,
    input logic                      late
);

  // Insert
  insert_only_when_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_queue_insert_valid_o
    |-> !busy_q && regs_scrub_cfg_i.enable && phy_scrub_init_done_i && (due_count_q != '0));

  // An offer is held until taken, unless the scrubber stops running
  insert_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_queue_insert_valid_o && !queue_scrub_insert_ready_i ##1 regs_scrub_cfg_i.enable
    && phy_scrub_init_done_i && !phy_scrub_failed_i && $stable(
      regs_scrub_cfg_i
  ) |-> scrub_queue_insert_valid_o && $stable(
      scrub_queue_insert_addr_o
  ));

  // Row range
  logic             row_end;
  logic [ROW_W-1:0] chosen_first_q;
  logic [ROW_W-1:0] chosen_last_q;

  assign row_end = insert_accept && (col_q == '1) && (bg_q == '1) && (bank_q == '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chosen_first_q <= '0;
      chosen_last_q  <= '0;
    end else if (row_end || (insert_accept && !walk_started_q)) begin
      chosen_first_q <= regs_scrub_cfg_i.row_first;
      chosen_last_q  <= regs_scrub_cfg_i.row_last;
    end
  end

  // A row chosen before a SCRUB_ROWS write is finished outside the new
  // range, so the insert is only checked while the range is the one that
  // chose its row.
  insert_row_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_queue_insert_valid_o && (regs_scrub_cfg_i.row_first <= regs_scrub_cfg_i.row_last)
    && (!walk_started_q || ((regs_scrub_cfg_i.row_first == chosen_first_q)
    && (regs_scrub_cfg_i.row_last == chosen_last_q)))
    |-> (scrub_queue_insert_addr_o.row >= regs_scrub_cfg_i.row_first) &&
      (scrub_queue_insert_addr_o.row <= regs_scrub_cfg_i.row_last));

  row_step_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_end && (regs_scrub_cfg_i.row_first <= regs_scrub_cfg_i.row_last)
    |=> (row_q >= $past(
      regs_scrub_cfg_i.row_first
  )) && (row_q <= $past(
      regs_scrub_cfg_i.row_last
  )));

  // One scrub at a time
  done_only_when_busy_a :
  assert property (@(posedge clk) disable iff (!rst_n) queue_scrub_done_valid_i |-> busy_q);

  read_result_only_when_busy_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rdp_scrub_result_valid_i |-> busy_q && !write_back_wait_q);

  written_only_after_corrected_a :
  assert property (@(posedge clk) disable iff (!rst_n) written |-> write_back_wait_q);

  queue_result_only_when_busy_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_queue_result_valid_o |-> busy_q && !queue_scrub_done_valid_i);

  write_back_with_result_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_queue_result_write_back_o |-> scrub_queue_result_valid_o);

  logic result_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_seen_q <= 1'b0;
    end else if (scrub_queue_result_valid_o || queue_scrub_done_valid_i) begin
      result_seen_q <= scrub_queue_result_valid_o;
    end
  end

  one_result_per_scrub_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_queue_result_valid_o |-> !result_seen_q);

  // Due count and lateness
  due_count_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) due_count_q <= 2'd2);

  due_while_busy_a :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q |-> due_count_q != '0);

  tick_counted_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    tick && !queue_scrub_done_valid_i && (due_count_q != 2'd2) |=> due_count_q == $past(
      due_count_q
  ) + 2'd1);

  late_until_end_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    late && busy_q && !queue_scrub_done_valid_i |=> late);

  // Arbiter block of a late scrub
  block_only_before_placement_a :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_arb_block_o |-> late && !busy_q);

  block_only_while_running_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_arb_block_o |-> regs_scrub_cfg_i.enable && phy_scrub_init_done_i && !phy_scrub_failed_i);

  // A block in cycle t stops host inserts from t + WR_BLOCK_LEAD on, and the
  // scrub takes the first cycle without one
  localparam int PLACE_CYCLES = WR_BLOCK_LEAD;

  late_placed_in_time_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_arb_block_o |-> ##[0:PLACE_CYCLES] (insert_accept || !scrub_arb_block_o));

  period_reload_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    tick && (regs_scrub_cfg_i.period > 1) |=> period_count_q == $past(
      regs_scrub_cfg_i.period
  ) - 1);

  busy_from_accept_a :
  assert property (@(posedge clk) disable iff (!rst_n) insert_accept |=> busy_q);

endmodule

bind mch_scrubber mch_scrubber_chk u_chk (.*);
