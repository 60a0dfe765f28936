// Checker for mch_rmw_merge
module mch_rmw_merge_chk
  import mch_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input mch_merge_req_t  queue_wrp_merge_req_i,
    input logic            wrp_queue_merge_ready_o,
    input mch_merge_line_t rdp_wrp_merge_line_i,
    input logic            wrp_rdp_merge_ready_o,
    input logic            read_granted,
    input logic            wbuf_merge_rd_valid_i,
    input logic            merge_wbuf_wb_valid_o,
    input mch_merge_done_t wrp_queue_merge_done_o,
    input logic            wrp_arb_wr_block_o
);

  block_leads_writeback_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    wrp_arb_wr_block_o |-> ##WR_BLOCK_LEAD merge_wbuf_wb_valid_o);

  writeback_was_announced_a :
  assert property (@(posedge clk) disable iff (!rst_n) merge_wbuf_wb_valid_o |-> $past(
      wrp_arb_wr_block_o, WR_BLOCK_LEAD
  ));

  done_after_writeback_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> wrp_queue_merge_done_o.valid == $past(
      merge_wbuf_wb_valid_o
  ));

  read_data_next_cycle_a :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> wbuf_merge_rd_valid_i == $past(
      read_granted
  ));

  request_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_wrp_merge_req_i.valid && !wrp_queue_merge_ready_o
    |=> queue_wrp_merge_req_i.valid && $stable(
      queue_wrp_merge_req_i
  ));

  dram_line_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rdp_wrp_merge_line_i.valid && !wrp_rdp_merge_ready_o
    |=> rdp_wrp_merge_line_i.valid && $stable(
      rdp_wrp_merge_line_i
  ));

  dram_ready_only_when_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    wrp_rdp_merge_ready_o |-> rdp_wrp_merge_line_i.valid);

  queue_ready_only_when_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    wrp_queue_merge_ready_o |-> queue_wrp_merge_req_i.valid);

endmodule

bind mch_rmw_merge mch_rmw_merge_chk u_chk (.*);
