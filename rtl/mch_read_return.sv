// Read return buffer of RET_SLOTS lines. A slot is taken by an RD at issue or
// by a forward, filled by the decoder (or with the forwarded write buffer
// line), and consumed once its line is complete and its RD has retired. Host
// reads and forwards leave as data responses, merge lines and corrected scrub
// lines go to the write path, and a DRAM line with an error raises one event.
// The two halves of each line sit in two RAMs so that the decoder writes one
// half per cycle and a slot is read out whole, and the decoder outcome is
// kept with the high half. In a failed subchannel every slot without a
// retired line is answered POISON, reads with no slot get a free one, no new
// forward starts, and the slots leave oldest first.
module mch_read_return
  import mch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input mch_ret_replay_t phy_ret_replay_i,
    input mch_dec_half_t   dec_ret_half_i,
    input mch_retire_t     phy_ret_retire_i,
    input mch_ret_alloc_t  queue_ret_alloc_i,

    // Failed subchannel
    input  logic              queue_ret_failed_i,
    input  logic              queue_ret_poison_valid_i,
    input  logic [HOST_W-1:0] queue_ret_poison_host_i,
    input  logic [ TAG_W-1:0] queue_ret_poison_tag_i,
    output logic              ret_queue_poison_ready_o,

    // Forwards
    input  mch_fwd_req_t  queue_ret_fwd_req_i,
    output logic          ret_queue_fwd_ready_o,
    output mch_fwd_done_t ret_queue_fwd_done_o,
    output mch_wbuf_idx_t ret_wrp_fwd_rd_o,
    input  logic          wrp_ret_fwd_rd_ready_i,
    input  mch_fwd_line_t wrp_ret_fwd_line_i,

    output logic [RET_SLOTS-1:0] ret_sched_free_o,

    // Consumers
    output mch_merge_line_t              ret_wrp_merge_line_o,
    input  logic                         wrp_ret_merge_ready_i,
    output logic                         ret_rsp_valid_o,
    output mch_rsp_t                     ret_rsp_o,
    output logic            [LINE_W-1:0] ret_rsp_line_o,
    input  logic                         rsp_ret_ready_i,

    // Scrub outcome and error events
    output logic       ret_scrub_result_valid_o,
    output logic       ret_scrub_result_corrected_o,
    output mch_event_t ret_log_event_o
);

  localparam int HALF_W = LINE_W / 2;
  localparam int FWD_HIDE_CYCLES = 3;
  localparam int CLAIM_AGE_W = 2;
  localparam int OUT_DEPTH = 3;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef struct packed {
    logic          busy;
    logic          retired;
    logic          present;
    logic          poison;
    logic          no_line;  // answered without a line, so no event or write-back
    mch_ret_kind_e kind;
  } slot_state_t;

  typedef struct packed {
    logic [HOST_W-1:0] host;
    logic [TAG_W-1:0]  tag;
    logic [QIDX_W-1:0] wq_index;
    mch_dram_addr_t    dram;
  } slot_owner_t;

  // Decoder outcome of a line, stored with its high half
  typedef struct packed {
    mch_line_status_e      status;
    logic [CHIP_IDX_W-1:0] chip;
    logic                  erasure;
    mch_event_syndrome_t   syndrome;
  } line_outcome_t;

  localparam int HIGH_W = HALF_W + $bits(line_outcome_t);

  typedef struct packed {
    mch_rsp_t          rsp;
    logic [LINE_W-1:0] line;
  } rsp_entry_t;

  typedef struct packed {
    logic [QIDX_W-1:0] wq_index;
    logic              uncorrectable;
    logic              scrub;
    logic [LINE_W-1:0] line;
  } merge_entry_t;

  slot_state_t [RET_SLOTS-1:0] slot_q;
  slot_owner_t [RET_SLOTS-1:0] owner_q;

  logic [RET_SLOTS-1:0] busy;
  logic [RET_SLOTS-1:0] alloc_onehot;

  always_comb begin
    for (int s = 0; s < RET_SLOTS; s++) begin
      busy[s] = slot_q[s].busy;
    end
    alloc_onehot = '0;
    if (queue_ret_alloc_i.valid) begin
      alloc_onehot[queue_ret_alloc_i.slot] = 1'b1;
    end
  end

  // Forward slot claim. The scheduler may still name a slot up to two cycles
  // after it last saw it free, so a claimed slot is hidden for three cycles
  // before the buffer read, and an RD that names it in that time takes it.
  logic                   claim_valid_q;
  logic [  RET_IDX_W-1:0] claim_slot_q;
  logic [CLAIM_AGE_W-1:0] claim_age_q;
  logic [  RET_SLOTS-1:0] claim_onehot;
  logic [  RET_SLOTS-1:0] claim_candidates;
  logic [  RET_IDX_W-1:0] claim_first;
  logic                   claim_start;
  logic                   claim_lost;
  logic                   fwd_commit;

  always_comb begin
    claim_onehot = '0;
    if (claim_valid_q) begin
      claim_onehot[claim_slot_q] = 1'b1;
    end
    claim_candidates = ~busy & ~claim_onehot & ~alloc_onehot;
    claim_first = '0;
    for (int s = RET_SLOTS - 1; s >= 0; s--) begin
      if (claim_candidates[s]) begin
        claim_first = RET_IDX_W'(s);
      end
    end
  end

  assign ret_sched_free_o = ~busy & ~claim_onehot;

  // POISON answers of a failed subchannel share the claim's pick of a free
  // slot
  logic [RET_IDX_W-1:0] poison_slot;
  logic                 poison_take;

  assign poison_slot = claim_first;
  assign ret_queue_poison_ready_o = queue_ret_failed_i && (claim_candidates != '0);
  assign poison_take = queue_ret_poison_valid_i && ret_queue_poison_ready_o;
  assign claim_lost = claim_valid_q && queue_ret_alloc_i.valid
                      && (queue_ret_alloc_i.slot == claim_slot_q);

  // Once failed no claim starts, and a claim in progress is dropped at the
  // end of the settle cycle. A buffer read may still be accepted in that
  // cycle, which keeps the failed flag off the accept, and the read queue
  // takes back a forward that is still waiting one cycle later.
  assign claim_start = queue_ret_fwd_req_i.valid && !claim_valid_q && (claim_candidates != '0)
                       && !queue_ret_failed_i;

  assign ret_wrp_fwd_rd_o = '{
          valid: claim_valid_q && (claim_age_q == CLAIM_AGE_W'(FWD_HIDE_CYCLES)),
          index: queue_ret_fwd_req_i.wq_index
      };
  assign fwd_commit = ret_wrp_fwd_rd_o.valid && wrp_ret_fwd_rd_ready_i;
  assign ret_queue_fwd_ready_o = fwd_commit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_valid_q <= 1'b0;
      claim_slot_q  <= '0;
      claim_age_q   <= '0;
    end else if (claim_start) begin
      claim_valid_q <= 1'b1;
      claim_slot_q  <= claim_first;
      claim_age_q   <= '0;
    end else if (claim_lost || fwd_commit || queue_ret_failed_i) begin
      claim_valid_q <= 1'b0;
    end else if (claim_valid_q && (claim_age_q != CLAIM_AGE_W'(FWD_HIDE_CYCLES))) begin
      claim_age_q <= claim_age_q + CLAIM_AGE_W'(1);
    end
  end

  // Forwarded line, written half by half around the decoder
  logic          [          1:0] fwd_pending_q;
  logic          [RET_IDX_W-1:0] fwd_slot_q;
  logic          [   QIDX_W-1:0] fwd_rq_index_q;
  logic          [   QIDX_W-1:0] fwd_wq_index_q;
  logic                          fwd_poison_q;
  logic          [   LINE_W-1:0] fwd_line_q;
  logic          [          1:0] fwd_write;
  logic                          fwd_complete;
  mch_fwd_done_t                 fwd_done_q;

  assign fwd_write[0] = fwd_pending_q[0] && !(dec_ret_half_i.valid && !dec_ret_half_i.half);
  assign fwd_write[1] = fwd_pending_q[1] && !(dec_ret_half_i.valid && dec_ret_half_i.half);
  assign fwd_complete = (fwd_pending_q != '0) && ((fwd_pending_q & ~fwd_write) == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_pending_q <= '0;
      fwd_done_q    <= '0;
    end else begin
      if (wrp_ret_fwd_line_i.valid) begin
        fwd_pending_q <= 2'b11;
      end else if (fwd_pending_q != '0) begin
        fwd_pending_q <= fwd_pending_q & ~fwd_write;
      end
      fwd_done_q <= '{valid: fwd_complete, rq_index: fwd_rq_index_q, wq_index: fwd_wq_index_q};
    end
  end

  always_ff @(posedge clk) begin
    if (fwd_commit) begin
      fwd_slot_q     <= claim_slot_q;
      fwd_rq_index_q <= queue_ret_fwd_req_i.rq_index;
      fwd_wq_index_q <= queue_ret_fwd_req_i.wq_index;
    end
  end

  always_ff @(posedge clk) begin
    if (wrp_ret_fwd_line_i.valid) begin
      fwd_poison_q <= wrp_ret_fwd_line_i.poison;
      fwd_line_q   <= wrp_ret_fwd_line_i.line;
    end
  end

  assign ret_queue_fwd_done_o = fwd_done_q;

  // Line RAMs, one per half
  logic                          pick_valid;
  logic          [RET_IDX_W-1:0] pick_slot;
  logic          [RET_SLOTS-1:0] pick_grant;
  logic          [   HALF_W-1:0] low_read_data;
  logic          [   HALF_W-1:0] high_read_data;
  line_outcome_t                 read_outcome;
  logic                          low_write;
  logic                          high_write;
  logic          [RET_IDX_W-1:0] low_write_addr;
  logic          [RET_IDX_W-1:0] high_write_addr;
  logic          [   HALF_W-1:0] low_write_data;
  logic          [   HIGH_W-1:0] high_write_data;

  always_comb begin
    low_write       = fwd_write[0];
    low_write_addr  = fwd_slot_q;
    low_write_data  = fwd_line_q[HALF_W-1:0];
    high_write      = fwd_write[1];
    high_write_addr = fwd_slot_q;
    high_write_data = {line_outcome_t'('0), fwd_line_q[LINE_W-1:HALF_W]};
    if (dec_ret_half_i.valid && !dec_ret_half_i.half && !queue_ret_failed_i) begin
      low_write      = 1'b1;
      low_write_addr = dec_ret_half_i.ret_slot;
      low_write_data = dec_ret_half_i.data;
    end
    if (dec_ret_half_i.valid && dec_ret_half_i.half && !queue_ret_failed_i) begin
      high_write = 1'b1;
      high_write_addr = dec_ret_half_i.ret_slot;
      high_write_data = {
        dec_ret_half_i.status,
        dec_ret_half_i.chip,
        dec_ret_half_i.erasure,
        dec_ret_half_i.syndrome,
        dec_ret_half_i.data
      };
    end
  end

  mch_ram_1r1w #(
      .WIDTH(HALF_W),
      .DEPTH(RET_SLOTS)
  ) u_low_ram (
      .clk      (clk),
      .wr_en_i  (low_write),
      .wr_addr_i(low_write_addr),
      .wr_data_i(low_write_data),
      .rd_en_i  (pick_valid),
      .rd_addr_i(pick_slot),
      .rd_data_o(low_read_data)
  );

  mch_ram_1r1w #(
      .WIDTH(HIGH_W),
      .DEPTH(RET_SLOTS)
  ) u_high_ram (
      .clk      (clk),
      .wr_en_i  (high_write),
      .wr_addr_i(high_write_addr),
      .wr_data_i(high_write_data),
      .rd_en_i  (pick_valid),
      .rd_addr_i(pick_slot),
      .rd_data_o({read_outcome, high_read_data})
  );

  // Slot state
  logic retire_read;

  assign retire_read = phy_ret_retire_i.valid
                       && ((phy_ret_retire_i.src == SRC_RQ) || (phy_ret_retire_i.src == SRC_WQ_MRD));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else begin
      for (int s = 0; s < RET_SLOTS; s++) begin
        if (queue_ret_alloc_i.valid && (queue_ret_alloc_i.slot == RET_IDX_W'(s))) begin
          slot_q[s] <= '{
              busy: 1'b1,
              retired: 1'b0,
              present: 1'b0,
              poison: 1'b0,
              no_line: 1'b0,
              kind: queue_ret_alloc_i.kind
          };
        end else if (fwd_commit && (claim_slot_q == RET_IDX_W'(s))) begin
          slot_q[s] <= '{
              busy: 1'b1,
              retired: 1'b1,
              present: 1'b0,
              poison: 1'b0,
              no_line: 1'b0,
              kind: RET_FORWARD
          };
        end else if (poison_take && (poison_slot == RET_IDX_W'(s))) begin
          slot_q[s] <= '{
              busy: 1'b1,
              retired: 1'b1,
              present: 1'b1,
              poison: 1'b1,
              no_line: 1'b1,
              kind: RET_HOST_READ
          };
        end else if (pick_grant[s]) begin
          slot_q[s].busy <= 1'b0;
        end else if (queue_ret_failed_i) begin
          // Only a line whose RD retired, or a forward, may still leave as
          // it is. The decoder has drained by now.
          if (slot_q[s].busy && (slot_q[s].kind != RET_FORWARD)
              && !(slot_q[s].present && slot_q[s].retired)) begin
            slot_q[s].retired <= 1'b1;
            slot_q[s].present <= 1'b1;
            slot_q[s].poison  <= 1'b1;
            slot_q[s].no_line <= 1'b1;
          end
          if (fwd_complete && (fwd_slot_q == RET_IDX_W'(s))) begin
            slot_q[s].present <= 1'b1;
            slot_q[s].poison  <= fwd_poison_q;
          end
        end else begin
          if (retire_read && (phy_ret_retire_i.ret_slot == RET_IDX_W'(s))) begin
            slot_q[s].retired <= 1'b1;
          end
          if (dec_ret_half_i.valid && dec_ret_half_i.half
              && (dec_ret_half_i.ret_slot == RET_IDX_W'(s))) begin
            slot_q[s].present <= 1'b1;
            slot_q[s].poison  <= (dec_ret_half_i.status == LINE_UNCORRECTABLE)
                                 || (dec_ret_half_i.status == LINE_POISON);
          end
          if (fwd_complete && (fwd_slot_q == RET_IDX_W'(s))) begin
            slot_q[s].present <= 1'b1;
            slot_q[s].poison  <= fwd_poison_q;
          end
          // A replayed RD brings its line again. Data from before the alert
          // must not count as present while the new line is on its way.
          if (phy_ret_replay_i.valid && (phy_ret_replay_i.ret_slot == RET_IDX_W'(s))) begin
            slot_q[s].present <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < RET_SLOTS; s++) begin
      if (queue_ret_alloc_i.valid && (queue_ret_alloc_i.slot == RET_IDX_W'(s))) begin
        owner_q[s] <= '{
            host: queue_ret_alloc_i.host,
            tag: queue_ret_alloc_i.tag,
            wq_index: queue_ret_alloc_i.wq_index,
            dram: queue_ret_alloc_i.dram
        };
      end else if (fwd_commit && (claim_slot_q == RET_IDX_W'(s))) begin
        owner_q[s] <= '{
            host: queue_ret_fwd_req_i.host,
            tag: queue_ret_fwd_req_i.tag,
            wq_index: queue_ret_fwd_req_i.wq_index,
            dram: '0
        };
      end else if (poison_take && (poison_slot == RET_IDX_W'(s))) begin
        owner_q[s] <= '{
            host: queue_ret_poison_host_i,
            tag: queue_ret_poison_tag_i,
            wq_index: '0,
            dram: '0
        };
      end
    end
  end

  // Consumption
  logic                            rsp_inflight_q;
  logic                            merge_inflight_q;
  logic          [OUT_COUNT_W-1:0] rsp_count;
  logic          [OUT_COUNT_W-1:0] merge_count;
  logic                            rsp_pop;
  logic                            merge_pop;
  logic                            rsp_room;
  logic                            merge_room;
  logic                            pick_to_rsp;
  slot_owner_t                     pick_owner_q;
  logic                            pick_poison_q;
  logic                            pick_no_line_q;
  mch_ret_kind_e                   pick_kind_q;

  // Room in the output FIFOs for a line picked now, registered from the
  // counts of the cycle before so that the pick starts from flops. It leaves
  // out the pop of its own cycle, which the third FIFO entry makes up for,
  // and it takes every merge line as pushed, although a clean scrub line is
  // not, which can hold back a pick for one cycle.
  logic                            rsp_room_q;
  logic                            merge_room_q;
  logic          [  OUT_COUNT_W:0] rsp_total_next;
  logic          [  OUT_COUNT_W:0] merge_total_next;

  assign rsp_total_next = (OUT_COUNT_W + 1)'(rsp_count) + (OUT_COUNT_W + 1)'(rsp_inflight_q)
      - (OUT_COUNT_W + 1)'(rsp_pop) + (OUT_COUNT_W + 1)'(pick_valid && pick_to_rsp);
  assign merge_total_next = (OUT_COUNT_W + 1)'(merge_count)
      + (OUT_COUNT_W + 1)'(merge_inflight_q) - (OUT_COUNT_W + 1)'(merge_pop)
      + (OUT_COUNT_W + 1)'(pick_valid && !pick_to_rsp);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_room_q   <= 1'b1;
      merge_room_q <= 1'b1;
    end else begin
      rsp_room_q   <= rsp_total_next < (OUT_COUNT_W + 1)'(OUT_DEPTH);
      merge_room_q <= merge_total_next < (OUT_COUNT_W + 1)'(OUT_DEPTH);
    end
  end

  assign rsp_room   = rsp_room_q;
  assign merge_room = merge_room_q;

  // Slot ages. Once failed, the pick takes the oldest ready slot, so the
  // answers leave in the order their slots were taken and the reads queued
  // first meet their bound.
  logic [RET_SLOTS-1:0]                slot_take;
  logic [RET_SLOTS-1:0][RET_SLOTS-1:0] slot_older;
  logic [RET_SLOTS-1:0]                slot_to_rsp;
  logic [RET_SLOTS-1:0]                ready_any;
  logic [RET_SLOTS-1:0]                ready_oldest;
  logic [RET_IDX_W-1:0]                oldest_slot;
  logic [RET_SLOTS-1:0]                round_robin_grant;
  logic [RET_IDX_W-1:0]                round_robin_slot;

  always_comb begin
    slot_take = alloc_onehot;
    if (fwd_commit) begin
      slot_take[claim_slot_q] = 1'b1;
    end
    if (poison_take) begin
      slot_take[poison_slot] = 1'b1;
    end
  end

  mch_age_matrix #(
      .N(RET_SLOTS)
  ) u_slot_age (
      .clk     (clk),
      .rst_n   (rst_n),
      .insert_i(slot_take),
      .remove_i(pick_grant),
      .older_o (slot_older)
  );

  always_comb begin
    for (int s = 0; s < RET_SLOTS; s++) begin
      slot_to_rsp[s] = (slot_q[s].kind == RET_HOST_READ) || (slot_q[s].kind == RET_FORWARD);
      ready_any[s] = slot_q[s].busy && slot_q[s].retired && slot_q[s].present
                     && (slot_to_rsp[s] ? rsp_room : merge_room);
    end
    for (int s = 0; s < RET_SLOTS; s++) begin
      ready_oldest[s] = ready_any[s] && !(|(slot_older[s] & ready_any));
    end
    oldest_slot = '0;
    for (int s = 0; s < RET_SLOTS; s++) begin
      if (ready_oldest[s]) begin
        oldest_slot = oldest_slot | RET_IDX_W'(s);
      end
    end
  end

  // The oldest pick runs beside the round robin and the failed flag only
  // chooses. Every busy slot is in the age matrix, so an oldest ready slot
  // exists whenever a ready one does. A failure lasts until reset, so the
  // pointer that moves meanwhile is never used again.
  mch_rr_pick #(
      .N(RET_SLOTS)
  ) u_pick (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_i        (ready_any),
      .advance_i    (pick_valid),
      .grant_o      (round_robin_grant),
      .grant_valid_o(pick_valid),
      .grant_index_o(round_robin_slot)
  );

  assign pick_grant  = queue_ret_failed_i ? ready_oldest : round_robin_grant;
  assign pick_slot   = queue_ret_failed_i ? oldest_slot : round_robin_slot;

  // The room count takes its FIFO from the one-hot grant, so the encoded
  // slot and its mux stay off the path back to the room flags
  assign pick_to_rsp = |(pick_grant & slot_to_rsp);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_inflight_q   <= 1'b0;
      merge_inflight_q <= 1'b0;
    end else begin
      rsp_inflight_q   <= pick_valid && pick_to_rsp;
      merge_inflight_q <= pick_valid && !pick_to_rsp;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      pick_owner_q <= owner_q[pick_slot];
      pick_poison_q <= slot_q[pick_slot].poison;
      pick_no_line_q <= slot_q[pick_slot].no_line;
      pick_kind_q <= slot_q[pick_slot].kind;
    end
  end

  rsp_entry_t   rsp_push;
  rsp_entry_t   rsp_head;
  merge_entry_t merge_push;
  merge_entry_t merge_head;
  logic         rsp_push_ready;
  logic         merge_push_ready;
  logic         merge_push_valid;
  logic         merge_valid;
  logic         scrub_line;
  logic         line_corrected;

  // A slot answered without a line leaves zeros, never the stale line of an
  // earlier read in its buffer place
  assign rsp_push = '{
          rsp: '{
              host: pick_owner_q.host,
              tag: pick_owner_q.tag,
              status: pick_poison_q ? RSP_POISON : RSP_OK
          },
          line: pick_no_line_q ? '0 : {high_read_data, low_read_data}
      };
  assign merge_push = '{
          wq_index: pick_owner_q.wq_index,
          uncorrectable: pick_poison_q,
          scrub: scrub_line,
          line: pick_no_line_q ? '0 : {high_read_data, low_read_data}
      };

  // Only a corrected scrub line goes on to the write path. A clean or
  // poisoned one ends the scrub here, and its reserved FIFO place is unused.
  assign scrub_line = merge_inflight_q && (pick_kind_q == RET_SCRUB);
  assign line_corrected = (read_outcome.status == LINE_CORRECTED) && !pick_no_line_q;
  assign merge_push_valid = merge_inflight_q && (!scrub_line || line_corrected);

  mch_fifo #(
      .WIDTH($bits(rsp_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_rsp_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(rsp_inflight_q),
      .push_data_i (rsp_push),
      .push_ready_o(rsp_push_ready),
      .pop_valid_o (ret_rsp_valid_o),
      .pop_data_o  (rsp_head),
      .pop_ready_i (rsp_ret_ready_i),
      .count_o     (rsp_count)
  );

  mch_fifo #(
      .WIDTH($bits(merge_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_merge_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(merge_push_valid),
      .push_data_i (merge_push),
      .push_ready_o(merge_push_ready),
      .pop_valid_o (merge_valid),
      .pop_data_o  (merge_head),
      .pop_ready_i (wrp_ret_merge_ready_i),
      .count_o     (merge_count)
  );

  assign rsp_pop = ret_rsp_valid_o && rsp_ret_ready_i;
  assign merge_pop = merge_valid && wrp_ret_merge_ready_i;

  assign ret_rsp_o = rsp_head.rsp;
  assign ret_rsp_line_o = rsp_head.line;
  assign ret_wrp_merge_line_o = '{
          valid: merge_valid,
          wq_index: merge_head.wq_index,
          uncorrectable: merge_head.uncorrectable,
          line: merge_head.line,
          scrub: merge_head.scrub
      };

  // Error events, one per consumed DRAM line at most. Forwards carry a clean
  // outcome, and an error that the failed chip's erasure explains is not logged.
  logic           event_valid;
  mch_event_src_e event_src;
  logic           event_valid_q;
  mch_event_t     event_q;
  logic           scrub_result_valid_q;
  logic           scrub_result_corrected_q;

  always_comb begin
    unique case (pick_kind_q)
      RET_MERGE: event_src = EVT_SRC_MERGE;
      RET_SCRUB: event_src = EVT_SRC_SCRUB;
      default:   event_src = EVT_SRC_HOST;
    endcase
  end

  assign event_valid = (rsp_inflight_q || merge_inflight_q) && (pick_kind_q != RET_FORWARD)
      && !pick_no_line_q
      && ((read_outcome.status == LINE_UNCORRECTABLE) || (line_corrected && !read_outcome.erasure));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_result_valid_q <= 1'b0;
      event_valid_q        <= 1'b0;
    end else begin
      scrub_result_valid_q <= scrub_line;
      event_valid_q        <= event_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_line) begin
      scrub_result_corrected_q <= line_corrected;
    end
    if (event_valid) begin
      event_q <= '{
          valid: 1'b1,
          kind: line_corrected ? EVT_CORRECTED : EVT_UNCORRECTABLE,
          src: event_src,
          dram: pick_owner_q.dram,
          chip: read_outcome.chip,
          syndrome: read_outcome.syndrome,
          host: (pick_kind_q == RET_SCRUB) ? '0 : pick_owner_q.host
      };
    end
  end

  assign ret_scrub_result_valid_o = scrub_result_valid_q;
  assign ret_scrub_result_corrected_o = scrub_result_corrected_q;
  always_comb begin
    ret_log_event_o       = event_q;
    ret_log_event_o.valid = event_valid_q;
  end

endmodule
