// Read data alignment. Each RD leaves a record of the cycle in which its
// first eight beats have all arrived, given t_cl and the RD's slot. A half
// burst is cut from a 16-lane window of this cycle's lanes over last cycle's,
// at the lane where the burst starts, and the second half follows in the next
// cycle. Beats that no half takes are reported. A half with missing beats is
// reported, and a burst whose first half misses beats is dropped whole. A
// second half that misses beats still goes out after its first half, so the
// decoder always sees pairs, and its RD is replayed before the line is used.
// The oldest record sits in a register ahead of the record FIFO, with its
// assembly compare made a cycle early, so that the whole and unexpected flags
// start from flops and the beat inputs. A RD's fields are registered before
// its record is made, which keeps the sequencer's lane choice and the record
// arithmetic out of one path.
module mch_phy_rd_align
  import mch_pkg::*;
#(
    parameter int TIME_W = 9
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic           [          NCK_W-1:0] regs_align_t_cl_i,
    input  logic           [         TIME_W-1:0] seq_align_now_i,
    input  logic                                 seq_align_issue_i,
    input  logic           [     SLOT_IDX_W-1:0] seq_align_slot_i,
    input  logic           [      RET_IDX_W-1:0] seq_align_ret_slot_i,
    input  mch_dram_addr_t                       seq_align_dram_i,
    input  mch_dfi_beats_t                       dfi_align_rddata_i,
    input  logic           [BEATS_PER_CYCLE-1:0] dfi_align_rddata_valid_i,
    output mch_rd_half_t                         align_rdp_half_o,
    output logic                                 align_seq_overflow_o,
    output logic                                 align_seq_unexpected_o,
    output logic                                 align_seq_drop_o,
    output logic           [      RET_IDX_W-1:0] align_seq_drop_slot_o,
    output logic                                 align_seq_whole_o,
    output mch_dram_addr_t                       align_seq_head_dram_o,
    output logic                                 align_seq_idle_o
);

  typedef struct packed {
    mch_dram_addr_t       dram;
    logic [RET_IDX_W-1:0] ret_slot;
    logic [TIME_W-1:0]    assemble_cycle;
    logic [1:0]           offset;
  } read_record_t;

  localparam int RECORD_W = $bits(read_record_t);

  // A RD holds a return slot until its data is consumed, so there are never
  // more than RET_SLOTS reads in flight. The head register holds one of them.
  localparam int RECORDS = RET_SLOTS;
  localparam int QUEUED_RECORDS = RECORDS - 1;

  logic                                                      issue_q;
  logic           [              SLOT_IDX_W-1:0]             issue_slot_q;
  logic           [               RET_IDX_W-1:0]             issue_ret_slot_q;
  mch_dram_addr_t                                            issue_dram_q;
  logic           [                     NCK_W:0]             data_clock;
  read_record_t                                              record_in;
  read_record_t                                              queued;
  read_record_t                                              head;
  logic                                                      push_ready;
  logic                                                      queued_valid;
  logic                                                      head_valid;
  logic                                                      head_due_q;
  logic                                                      head_load;
  logic                                                      pop;
  logic           [$clog2(QUEUED_RECORDS+1)-1:0]             unused_record_count;

  logic                                                      second_half_q;
  logic                                                      drop_burst_q;
  logic           [         BEATS_PER_CYCLE-1:2][BEAT_W-1:0] previous_q;
  logic           [         BEATS_PER_CYCLE-1:0]             previous_valid_q;
  logic           [         BEATS_PER_CYCLE-1:0]             previous_taken_q;
  logic                                                      half_valid_q;
  logic           [               RET_IDX_W-1:0]             half_ret_slot_q;
  logic                                                      half_second_q;
  logic                                                      half_straddles_q;
  mch_dfi_beats_t                                            half_beats_q;

  logic                                                      assemble;
  mch_dfi_beats_t                                            half_beats;
  logic           [         BEATS_PER_CYCLE-1:0]             current_used;
  logic           [         BEATS_PER_CYCLE-1:0]             previous_used;
  logic                                                      missing;
  logic                                                      drop_half;

  // Issue stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= 1'b0;
    end else begin
      issue_q <= seq_align_issue_i;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_align_issue_i) begin
      issue_slot_q     <= seq_align_slot_i;
      issue_ret_slot_q <= seq_align_ret_slot_i;
      issue_dram_q     <= seq_align_dram_i;
    end
  end

  // Record per RD, a cycle after its issue, so the current cycle already is
  // the one in which the RD is driven. A burst that starts mid-cycle has its
  // first half complete one cycle after its first beat, so the assembly cycle
  // rounds up.
  assign data_clock = (NCK_W + 1)'(issue_slot_q) + (NCK_W + 1)'(regs_align_t_cl_i);

  always_comb begin
    record_in.dram = issue_dram_q;
    record_in.ret_slot = issue_ret_slot_q;
    record_in.assemble_cycle = seq_align_now_i + TIME_W'(data_clock[NCK_W:2])
                               + TIME_W'(data_clock[1:0] != 2'd0);
    record_in.offset = data_clock[1:0];
  end

  // The FIFO can only be full while the head register holds a record, so its
  // room is the room of both
  mch_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(QUEUED_RECORDS)
  ) u_records (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(issue_q),
      .push_data_i (record_in),
      .push_ready_o(push_ready),
      .pop_valid_o (queued_valid),
      .pop_data_o  (queued),
      .pop_ready_i (head_load),
      .count_o     (unused_record_count)
  );

  // Head record. A record waits at least a cycle in the FIFO, which its
  // t_cl of 16 or more leaves time for even after the issue stage, so the
  // early compare never misses its assembly cycle.
  logic              head_valid_next;
  logic [TIME_W-1:0] head_next_cycle;

  assign head_load       = !head_valid || pop;
  assign head_valid_next = head_load ? queued_valid : 1'b1;
  assign head_next_cycle = head_load ? queued.assemble_cycle : head.assemble_cycle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
      head_due_q <= 1'b0;
    end else begin
      if (head_load) begin
        head_valid <= queued_valid;
      end
      head_due_q <= head_valid_next && (head_next_cycle == seq_align_now_i + TIME_W'(1));
    end
  end

  always_ff @(posedge clk) begin
    if (head_load && queued_valid) begin
      head <= queued;
    end
  end

  assign assemble = head_valid && (second_half_q || head_due_q);
  assign pop      = assemble && second_half_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_half_q <= 1'b0;
    end else if (assemble) begin
      second_half_q <= !second_half_q;
    end
  end

  // Half cut from {this cycle's lanes, last cycle's lanes}
  always_comb begin
    unique case (head.offset)
      2'd0: begin
        half_beats    = dfi_align_rddata_i;
        current_used  = 8'hff;
        previous_used = 8'h00;
      end
      2'd1: begin
        half_beats    = {dfi_align_rddata_i[1:0], previous_q[7:2]};
        current_used  = 8'h03;
        previous_used = 8'hfc;
      end
      2'd2: begin
        half_beats    = {dfi_align_rddata_i[3:0], previous_q[7:4]};
        current_used  = 8'h0f;
        previous_used = 8'hf0;
      end
      default: begin
        half_beats    = {dfi_align_rddata_i[5:0], previous_q[7:6]};
        current_used  = 8'h3f;
        previous_used = 8'hc0;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_valid_q <= '0;
      previous_taken_q <= '0;
    end else begin
      previous_valid_q <= dfi_align_rddata_valid_i;
      previous_taken_q <= assemble ? current_used : '0;
    end
  end

  always_ff @(posedge clk) begin
    previous_q <= dfi_align_rddata_i[BEATS_PER_CYCLE-1:2];
  end

  // Dropped halves. The second half of a dropped burst is reported only for
  // beats of its own that are missing, because each report is a beat error
  // of its own and settle waits for the last one.
  assign missing = assemble && (|((current_used & ~dfi_align_rddata_valid_i)
                                  | (previous_used & ~previous_valid_q)));
  assign drop_half = assemble && (second_half_q ? drop_burst_q : missing);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_burst_q <= 1'b0;
    end else if (assemble) begin
      drop_burst_q <= !second_half_q && missing;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_valid_q <= 1'b0;
    end else begin
      half_valid_q <= assemble && !drop_half;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_ret_slot_q  <= '0;
      half_second_q    <= 1'b0;
      half_straddles_q <= 1'b0;
    end else if (assemble) begin
      half_ret_slot_q  <= head.ret_slot;
      half_second_q    <= second_half_q;
      half_straddles_q <= head.offset != 2'd0;
    end
  end

  always_ff @(posedge clk) begin
    if (assemble) begin
      half_beats_q <= half_beats;
    end
  end

  assign align_rdp_half_o = '{
          valid: half_valid_q,
          ret_slot: half_ret_slot_q,
          half: half_second_q,
          straddles: half_straddles_q,
          beats: half_beats_q
      };

  // A lane is unexpected once it has been in the window for both of its
  // cycles without being taken
  assign align_seq_overflow_o = issue_q && !push_ready;
  assign align_seq_unexpected_o = |(previous_valid_q & ~previous_taken_q
                                    & ~(assemble ? previous_used : '0));
  assign align_seq_drop_o = missing;
  assign align_seq_drop_slot_o = head.ret_slot;
  assign align_seq_whole_o = assemble && second_half_q && !missing && !drop_burst_q
                             && !align_seq_unexpected_o;

  // Address of the oldest RD whose burst has not been cut whole
  always_comb begin
    if (head_valid) begin
      align_seq_head_dram_o = head.dram;
    end else if (queued_valid) begin
      align_seq_head_dram_o = queued.dram;
    end else if (issue_q) begin
      align_seq_head_dram_o = issue_dram_q;
    end else begin
      align_seq_head_dram_o = '0;
    end
  end

  assign align_seq_idle_o = !head_valid && !queued_valid && !issue_q;

endmodule
