// Checker for mch_write_buffer
module mch_write_buffer_chk
  import mch_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input mch_insert_t   arb_wbuf_insert_i,
    input mch_wbuf_idx_t queue_wbuf_alloc_i,
    input logic          merge_wbuf_wb_valid_i,
    input logic          wr_read,
    input mch_wbuf_idx_t merge_wbuf_rd_i,
    input logic          wbuf_merge_rd_grant_o,
    input mch_wbuf_idx_t rdp_wbuf_fwd_rd_i,
    input logic          wbuf_rdp_fwd_rd_ready_o,
    input logic          wbuf_enc_valid_o,
    input logic          wbuf_merge_rd_valid_o,
    input mch_fwd_line_t wbuf_rdp_fwd_line_o
);

  no_writeback_with_insert_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(merge_wbuf_wb_valid_i && queue_wbuf_alloc_i.valid));

  write_insert_has_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_wbuf_insert_i.valid && arb_wbuf_insert_i.is_write |-> queue_wbuf_alloc_i.valid);

  one_read_per_cycle_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {wr_read, wbuf_merge_rd_grant_o, wbuf_rdp_fwd_rd_ready_o}
  ));

  merge_grant_requested_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    wbuf_merge_rd_grant_o |-> merge_wbuf_rd_i.valid);

  // A refused forward read keeps its index while it is offered. The read
  // return withdraws one only at the end of a failure's settle cycle, which
  // its own checker asserts, because this unit does not see the failure.
  fwd_request_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rdp_wbuf_fwd_rd_i.valid && !wbuf_rdp_fwd_rd_ready_o
    |=> !rdp_wbuf_fwd_rd_i.valid || (rdp_wbuf_fwd_rd_i.index == $past(
      rdp_wbuf_fwd_rd_i.index
  )));

  read_data_next_cycle_a :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> wbuf_enc_valid_o == $past(
      wr_read
  ) && wbuf_merge_rd_valid_o == $past(
      wbuf_merge_rd_grant_o
  ) && wbuf_rdp_fwd_line_o.valid == $past(
      wbuf_rdp_fwd_rd_ready_o
  ));

endmodule

bind mch_write_buffer mch_write_buffer_chk u_chk (.*);
