// Checker for mch_read_return
module mch_read_return_chk
  import mch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input mch_dec_half_t                  dec_ret_half_i,
    input mch_ret_alloc_t                 queue_ret_alloc_i,
    input logic                           retire_read,
    input logic                           queue_ret_failed_i,
    input logic                           poison_take,
    input logic           [RET_IDX_W-1:0] poison_slot,
    input logic                           event_valid,
    input logic                           pick_no_line_q,
    input mch_retire_t                    phy_ret_retire_i,

    input mch_fwd_req_t                  queue_ret_fwd_req_i,
    input logic                          ret_queue_fwd_ready_o,
    input mch_wbuf_idx_t                 ret_wrp_fwd_rd_o,
    input logic                          wrp_ret_fwd_rd_ready_i,
    input mch_fwd_line_t                 wrp_ret_fwd_line_i,
    input logic                          fwd_commit,
    input logic                          claim_start,
    input logic          [          1:0] fwd_pending_q,
    input logic                          claim_valid_q,
    input logic          [RET_IDX_W-1:0] claim_slot_q,

    input logic [RET_SLOTS-1:0] ret_sched_free_o,
    input logic [RET_SLOTS-1:0] busy,
    input logic [RET_SLOTS-1:0] pick_grant,
    input logic [RET_SLOTS-1:0] ready_oldest,
    input logic [RET_SLOTS-1:0] ready_any,
    input logic [RET_SLOTS-1:0] slot_take,
    input logic                 pick_valid,
    input logic [RET_IDX_W-1:0] pick_slot,

    input logic rsp_inflight_q,
    input logic rsp_room_q,
    input logic merge_room_q,
    input logic [1:0] rsp_count,
    input logic [1:0] merge_count,
    input logic rsp_push_ready,
    input logic merge_inflight_q,
    input logic merge_push_ready,

    input mch_merge_line_t              ret_wrp_merge_line_o,
    input logic                         wrp_ret_merge_ready_i,
    input logic                         ret_rsp_valid_o,
    input mch_rsp_t                     ret_rsp_o,
    input logic            [LINE_W-1:0] ret_rsp_line_o,
    input logic                         rsp_ret_ready_i,

    input mch_ret_kind_e pick_kind_q,
    input logic          ret_scrub_result_valid_o,
    input mch_event_t    ret_log_event_o
);

  logic [RET_SLOTS-1:0] free_d1_q;
  logic [RET_SLOTS-1:0] free_d2_q;
  logic [RET_SLOTS-1:0] free_d3_q;
  logic                 failed_previous_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_d1_q         <= '0;
      free_d2_q         <= '0;
      free_d3_q         <= '0;
      failed_previous_q <= 1'b0;
    end else begin
      free_d1_q         <= ret_sched_free_o;
      free_d2_q         <= free_d1_q;
      free_d3_q         <= free_d2_q;
      failed_previous_q <= queue_ret_failed_i;
    end
  end

  // Allocation
  alloc_to_idle_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_ret_alloc_i.valid |-> !busy[queue_ret_alloc_i.slot]);

  alloc_seen_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_ret_alloc_i.valid
    |-> free_d1_q[queue_ret_alloc_i.slot] || free_d2_q[queue_ret_alloc_i.slot]);

  alloc_kind_from_dram_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_ret_alloc_i.valid |-> queue_ret_alloc_i.kind != RET_FORWARD);

  // Answers of a failed subchannel
  poison_to_idle_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    poison_take |-> queue_ret_failed_i && !busy[poison_slot] && !queue_ret_alloc_i.valid
                    && !(claim_valid_q && (claim_slot_q == poison_slot)));

  no_event_without_line_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_no_line_q && (rsp_inflight_q || merge_inflight_q) |-> !event_valid);

  // Forwards
  fwd_read_after_hiding_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    ret_wrp_fwd_rd_o.valid
    |-> claim_valid_q && !busy[claim_slot_q] && !ret_sched_free_o[claim_slot_q]
        && !free_d1_q[claim_slot_q] && !free_d2_q[claim_slot_q] && !free_d3_q[claim_slot_q]);

  // The settled failure withdraws a buffer read at the end of the settle
  // cycle and a forward request one cycle later, and nothing else does
  fwd_read_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    ret_wrp_fwd_rd_o.valid && !wrp_ret_fwd_rd_ready_i && !queue_ret_failed_i
    |=> ret_wrp_fwd_rd_o.valid && $stable(
      ret_wrp_fwd_rd_o
  ));

  fwd_request_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_ret_fwd_req_i.valid && !ret_queue_fwd_ready_o
    && !(queue_ret_failed_i && failed_previous_q)
    |=> queue_ret_fwd_req_i.valid && $stable(
      queue_ret_fwd_req_i
  ));

  // A buffer read may still be accepted in the settle cycle, and none after
  failed_starts_no_forward_a :
  assert property (@(posedge clk) disable iff (!rst_n) queue_ret_failed_i |-> !claim_start);

  failed_reads_no_buffer_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_ret_failed_i |=> !ret_wrp_fwd_rd_o.valid && !ret_queue_fwd_ready_o);

  failed_drops_claim_a :
  assert property (@(posedge clk) disable iff (!rst_n) queue_ret_failed_i |=> !claim_valid_q);

  fwd_line_next_cycle_a :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> wrp_ret_fwd_line_i.valid == $past(
      fwd_commit
  ));

  fwd_line_not_overrun_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    wrp_ret_fwd_line_i.valid |-> fwd_pending_q == '0);

  // Decoder writes and retirement
  decoder_writes_read_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_ret_half_i.valid |-> busy[dec_ret_half_i.ret_slot]);

  retire_names_read_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    retire_read |-> busy[phy_ret_retire_i.ret_slot]);

  // Consumption, against retirements tracked here
  logic [RET_SLOTS-1:0] retired_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retired_q <= '0;
    end else begin
      for (int s = 0; s < RET_SLOTS; s++) begin
        if (queue_ret_alloc_i.valid && queue_ret_alloc_i.slot == RET_IDX_W'(s)) begin
          retired_q[s] <= 1'b0;
        end else if (fwd_commit && claim_slot_q == RET_IDX_W'(s)) begin
          retired_q[s] <= 1'b1;
        end else if (poison_take && poison_slot == RET_IDX_W'(s)) begin
          retired_q[s] <= 1'b1;
        end else if (retire_read && phy_ret_retire_i.ret_slot == RET_IDX_W'(s)) begin
          retired_q[s] <= 1'b1;
        end else if (queue_ret_failed_i && busy[s]) begin
          retired_q[s] <= 1'b1;
        end
      end
    end
  end

  consume_after_retire_a :
  assert property (@(posedge clk) disable iff (!rst_n) (pick_grant & ~retired_q) == '0);

  consume_only_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n) (pick_grant & ~ready_any) == '0);

  // The pick relies on a failure lasting until reset
  failed_until_reset_a :
  assert property (@(posedge clk) disable iff (!rst_n) queue_ret_failed_i |=> queue_ret_failed_i);

  consume_one_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick_grant));

  free_means_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) (ret_sched_free_o & busy) == '0);

  // The registered room flags may only err on the safe side
  room_flags_safe_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rsp_room_q |-> (3'(rsp_count) + 3'(rsp_inflight_q)) < 3'd3)
    and (merge_room_q |-> (3'(merge_count) + 3'(merge_inflight_q)) < 3'd3));

  output_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rsp_inflight_q |-> rsp_push_ready) and (merge_inflight_q |-> merge_push_ready));

  rsp_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    ret_rsp_valid_o && !rsp_ret_ready_i
    |=> ret_rsp_valid_o && $stable(
      ret_rsp_o
  ) && $stable(
      ret_rsp_line_o
  ));

  merge_line_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    ret_wrp_merge_line_o.valid && !wrp_ret_merge_ready_i
    |=> ret_wrp_merge_line_o.valid && $stable(
      ret_wrp_merge_line_o
  ));

  // Events and scrub outcomes follow a consumed slot of their kind
  event_after_dram_line_a :
  assert property (@(posedge clk) disable iff (!rst_n) ret_log_event_o.valid |-> $past(
      (rsp_inflight_q || merge_inflight_q) && (pick_kind_q != RET_FORWARD)
  ));

  event_kind_is_error_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    ret_log_event_o.valid
    |-> (ret_log_event_o.kind == EVT_CORRECTED) || (ret_log_event_o.kind == EVT_UNCORRECTABLE));

  scrub_result_after_scrub_line_a :
  assert property (@(posedge clk) disable iff (!rst_n) ret_scrub_result_valid_o |-> $past(
      merge_inflight_q && (pick_kind_q == RET_SCRUB)
  ));

  // Once failed, the pick takes the ready slot that was taken first, by a
  // count of slot takes kept here apart from the slots' age matrix
  logic [31:0] take_count_q;
  logic [31:0] taken_at_q    [RET_SLOTS];
  logic        pick_in_order;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_count_q <= '0;
    end else if (slot_take != '0) begin
      take_count_q <= take_count_q + 32'd1;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < RET_SLOTS; s++) begin
      if (slot_take[s]) begin
        taken_at_q[s] <= take_count_q;
      end
    end
  end

  always_comb begin
    pick_in_order = 1'b1;
    for (int s = 0; s < RET_SLOTS; s++) begin
      if (ready_any[s] && (taken_at_q[s] < taken_at_q[pick_slot])) begin
        pick_in_order = 1'b0;
      end
    end
  end

  failed_pick_oldest_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (queue_ret_failed_i && pick_valid) |-> pick_in_order);

  ready_line_offered_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ready_any != '0) |-> pick_valid && (|pick_grant) && ((ready_oldest & ~ready_any) == '0));

  failed_pick_one_oldest_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_ret_failed_i && (ready_any != '0) |-> $onehot(
      ready_oldest
  ));

endmodule

bind mch_read_return mch_read_return_chk u_chk (.*);
