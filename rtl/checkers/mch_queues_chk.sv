// Checker for mch_queues, across its read and write queue
module mch_queues_chk
  import mch_pkg::*;
#(
    parameter  int QUEUE_DEPTH = 32,
    localparam int INDEX_W     = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic          [QUEUE_DEPTH-1:0]      read_linked,
    input logic          [QUEUE_DEPTH-1:0][2:0] read_state,
    input logic          [     QIDX_W-1:0]      read_source [QUEUE_DEPTH],
    input mch_wbuf_idx_t                        rq_wq_unlink,
    input logic          [QUEUE_DEPTH-1:0]      write_valid
);

  localparam logic [2:0] RQ_FORWARD_SENT = 3'd4;

  // A read that counts on its write entry, linked or with its forward sent,
  // and a pending unlink, find that entry still held
  for (genvar k = 0; k < QUEUE_DEPTH; k++) begin : g_read
    source_held_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      (read_linked[k] || (read_state[k] == RQ_FORWARD_SENT))
        |-> write_valid[read_source[k][INDEX_W-1:0]]);
  end

  unlink_source_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rq_wq_unlink.valid |-> write_valid[rq_wq_unlink.index[INDEX_W-1:0]]);

endmodule

bind mch_queues mch_queues_chk #(
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .read_linked (u_read_queue.linked_q),
    .read_state  (u_read_queue.state_q),
    .read_source (u_read_queue.source_q),
    .rq_wq_unlink(rq_wq_unlink),
    .write_valid (u_write_queue.valid)
);
