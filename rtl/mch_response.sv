// Responses of one port. The data channel takes read lines from the two
// subchannels of the channel in round-robin order, offering its ready a cycle
// ahead. The no-data channel merges write completions, parked in a pool of
// NODATA_POOL entries that the arbiter reserves at the grant, with the port's
// error responses, also round robin. Each channel leaves through a two-entry
// output queue, so the link sees valid and payload straight from flops and a
// held response never changes. The ingress learns from a registered pulse when
// the link has taken one of its errors, since only then may the slot go.
module mch_response
  import mch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Subchannel read lines
    input  logic     [SUBCH_PER_CHANNEL-1:0]             sub_rsp_valid_i,
    input  mch_rsp_t [SUBCH_PER_CHANNEL-1:0]             sub_rsp_i,
    input  logic     [SUBCH_PER_CHANNEL-1:0][LINE_W-1:0] sub_rsp_line_i,
    output logic     [SUBCH_PER_CHANNEL-1:0]             rsp_sub_ready_o,

    // Write completions
    input  logic     arb_rsp_cpl_valid_i,
    input  mch_rsp_t arb_rsp_cpl_i,
    output logic     rsp_arb_cpl_release_o,

    // Ingress errors
    input  logic     ingress_rsp_err_valid_i,
    input  mch_rsp_t ingress_rsp_err_i,
    output logic     rsp_ingress_err_ready_o,
    output logic     rsp_ingress_err_taken_o,

    // Link
    output logic                  rsp_host_data_valid_o,
    output mch_rsp_t              rsp_host_data_o,
    output logic     [LINE_W-1:0] rsp_host_data_line_o,
    input  logic                  host_rsp_data_ready_i,
    output logic                  rsp_host_nodata_valid_o,
    output mch_rsp_t              rsp_host_nodata_o,
    input  logic                  host_rsp_nodata_ready_i
);

  localparam int RSP_W = $bits(mch_rsp_t);
  localparam int OUT_DEPTH = 2;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int POOL_COUNT_W = $clog2(NODATA_POOL + 1);
  localparam int SUBCH_INDEX_W = $clog2(SUBCH_PER_CHANNEL);
  localparam int SOURCE_CPL = 0;
  localparam int SOURCE_ERR = 1;

  // Data channel
  // The ready goes to one subchannel at a time from a flop. The offer for a
  // cycle is made in the cycle before, from the room that the output queue
  // will have and the valids of that cycle, and it turns to the other
  // subchannel after each transfer. Valid holds until ready, so a waiting
  // subchannel keeps its offer, and no path runs from a valid input to a
  // ready output. The index arithmetic assumes two subchannels per channel.
  logic [SUBCH_PER_CHANNEL-1:0] offer_q;
  logic [SUBCH_PER_CHANNEL-1:0] offer_next;
  logic [    SUBCH_INDEX_W-1:0] prefer_q;
  logic [    SUBCH_INDEX_W-1:0] prefer_next;
  logic [    SUBCH_INDEX_W-1:0] other_next;
  logic [    SUBCH_INDEX_W-1:0] data_index;
  logic                         data_push;
  logic                         data_pop;
  logic                         data_room_next;
  logic                         unused_data_push_ready;
  logic [      OUT_COUNT_W-1:0] data_count;

  assign data_push = |(sub_rsp_valid_i & offer_q);
  assign data_index = SUBCH_INDEX_W'(offer_q[1]);
  assign data_pop = rsp_host_data_valid_o && host_rsp_data_ready_i;
  assign prefer_next = data_push ? ~data_index : prefer_q;
  assign other_next = ~prefer_next;

  // Room in the next cycle
  assign data_room_next = (data_count + OUT_COUNT_W'(data_push) - OUT_COUNT_W'(data_pop))
                          < OUT_COUNT_W'(OUT_DEPTH);

  always_comb begin
    offer_next = '0;
    if (data_room_next) begin
      if (sub_rsp_valid_i[prefer_next] || !sub_rsp_valid_i[other_next]) begin
        offer_next[prefer_next] = 1'b1;
      end else begin
        offer_next[other_next] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q <= '0;
    end else if (offer_q != offer_next) begin
      offer_q <= offer_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_q <= '0;
    end else if (data_push) begin
      prefer_q <= prefer_next;
    end
  end

  assign rsp_sub_ready_o = offer_q;

  mch_fifo #(
      .WIDTH     (RSP_W + LINE_W),
      .DEPTH     (OUT_DEPTH),
      .HEAD_FLOPS(1'b1)
  ) u_data_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(data_push),
      .push_data_i ({sub_rsp_i[data_index], sub_rsp_line_i[data_index]}),
      .push_ready_o(unused_data_push_ready),
      .pop_valid_o (rsp_host_data_valid_o),
      .pop_data_o  ({rsp_host_data_o, rsp_host_data_line_o}),
      .pop_ready_i (host_rsp_data_ready_i),
      .count_o     (data_count)
  );

  // Completion pool. The arbiter grants a write only with a place reserved
  // here, so a push always finds room and the pool has no ready.
  logic                        unused_cpl_push_ready;
  logic                        cpl_valid;
  mch_rsp_t                    cpl_head;
  logic                        cpl_pop;
  logic     [POOL_COUNT_W-1:0] unused_cpl_count;
  logic                        release_q;

  mch_fifo #(
      .WIDTH(RSP_W),
      .DEPTH(NODATA_POOL)
  ) u_cpl_pool (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(arb_rsp_cpl_valid_i),
      .push_data_i (arb_rsp_cpl_i),
      .push_ready_o(unused_cpl_push_ready),
      .pop_valid_o (cpl_valid),
      .pop_data_o  (cpl_head),
      .pop_ready_i (cpl_pop),
      .count_o     (unused_cpl_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= 1'b0;
    end else if (release_q || cpl_pop) begin
      release_q <= cpl_pop;
    end
  end

  assign rsp_arb_cpl_release_o = release_q;

  // No-data channel
  // Round robin between the completion pool and the ingress errors. The
  // error's ready is offered whether or not an error waits, so that the error
  // valid input never reaches the ready output.
  logic     [            1:0] nodata_grant;
  logic                       nodata_grant_valid;
  logic                       nodata_index;
  logic                       nodata_push_ready;
  logic                       nodata_push;
  logic                       error_offered;
  logic                       prefer_error_q;
  mch_rsp_t                   nodata_rsp;
  logic                       nodata_head_error;
  logic                       error_taken;
  logic                       error_taken_q;
  logic     [OUT_COUNT_W-1:0] unused_nodata_count;

  assign error_offered            = prefer_error_q || !cpl_valid;
  assign nodata_grant[SOURCE_ERR] = ingress_rsp_err_valid_i && error_offered;
  assign nodata_grant[SOURCE_CPL] = cpl_valid && !nodata_grant[SOURCE_ERR];
  assign nodata_grant_valid       = cpl_valid || ingress_rsp_err_valid_i;
  assign nodata_index             = nodata_grant[SOURCE_ERR];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_error_q <= 1'b0;
    end else if (nodata_push) begin
      prefer_error_q <= nodata_grant[SOURCE_CPL];
    end
  end

  assign nodata_push             = nodata_grant_valid && nodata_push_ready;
  assign cpl_pop                 = nodata_push && nodata_grant[SOURCE_CPL];
  assign rsp_ingress_err_ready_o = nodata_push_ready && error_offered;
  assign nodata_rsp              = (nodata_index == 1'(SOURCE_ERR)) ? ingress_rsp_err_i : cpl_head;

  // A failed write also completes with ERROR, so each entry keeps its source
  mch_fifo #(
      .WIDTH     (RSP_W + 1),
      .DEPTH     (OUT_DEPTH),
      .HEAD_FLOPS(1'b1)
  ) u_nodata_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(nodata_grant_valid),
      .push_data_i ({nodata_index, nodata_rsp}),
      .push_ready_o(nodata_push_ready),
      .pop_valid_o (rsp_host_nodata_valid_o),
      .pop_data_o  ({nodata_head_error, rsp_host_nodata_o}),
      .pop_ready_i (host_rsp_nodata_ready_i),
      .count_o     (unused_nodata_count)
  );

  // Error taken by the link
  assign error_taken = rsp_host_nodata_valid_o && host_rsp_nodata_ready_i && nodata_head_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_taken_q <= 1'b0;
    end else if (error_taken_q || error_taken) begin
      error_taken_q <= error_taken;
    end
  end

  assign rsp_ingress_err_taken_o = error_taken_q;

endmodule
