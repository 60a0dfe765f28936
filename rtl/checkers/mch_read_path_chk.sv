// Checker for mch_read_path
module mch_read_path_chk
  import mch_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input mch_ret_alloc_t                 queue_rdp_ret_alloc_i,
    input logic           [RET_SLOTS-1:0] rdp_sched_ret_free_o,
    input mch_fwd_req_t                   queue_rdp_fwd_req_i,
    input logic                           rdp_queue_fwd_ready_o,
    input mch_fwd_done_t                  rdp_queue_fwd_done_o
);

  // Every accepted forward reports done exactly once, in order
  logic [2:0] fwd_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_open_q <= '0;
    end else begin
      fwd_open_q <= fwd_open_q + 3'(queue_rdp_fwd_req_i.valid && rdp_queue_fwd_ready_o)
                    - 3'(rdp_queue_fwd_done_o.valid);
    end
  end

  fwd_done_after_accept_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rdp_queue_fwd_done_o.valid |-> fwd_open_q != '0);

  fwd_done_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_rdp_fwd_req_i.valid && rdp_queue_fwd_ready_o |-> ##[1:4] rdp_queue_fwd_done_o.valid);

  allocated_slot_hidden_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_rdp_ret_alloc_i.valid |=> !rdp_sched_ret_free_o[$past(
      queue_rdp_ret_alloc_i.slot
  )]);

endmodule

bind mch_read_path mch_read_path_chk u_chk (.*);
