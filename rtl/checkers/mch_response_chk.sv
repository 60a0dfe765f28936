// Checker for mch_response
module mch_response_chk
  import mch_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic     [SUBCH_PER_CHANNEL-1:0]             sub_rsp_valid_i,
    input mch_rsp_t [SUBCH_PER_CHANNEL-1:0]             sub_rsp_i,
    input logic     [SUBCH_PER_CHANNEL-1:0][LINE_W-1:0] sub_rsp_line_i,
    input logic     [SUBCH_PER_CHANNEL-1:0]             rsp_sub_ready_o,
    input logic                                         arb_rsp_cpl_valid_i,
    input mch_rsp_t                                     arb_rsp_cpl_i,
    input logic                                         rsp_arb_cpl_release_o,
    input logic                                         ingress_rsp_err_valid_i,
    input mch_rsp_t                                     ingress_rsp_err_i,
    input logic                                         rsp_ingress_err_ready_o,
    input logic                                         rsp_ingress_err_taken_o,
    input logic                                         rsp_host_data_valid_o,
    input mch_rsp_t                                     rsp_host_data_o,
    input logic     [           LINE_W-1:0]             rsp_host_data_line_o,
    input logic                                         host_rsp_data_ready_i,
    input logic                                         rsp_host_nodata_valid_o,
    input mch_rsp_t                                     rsp_host_nodata_o,
    input logic                                         host_rsp_nodata_ready_i
);

  localparam int RSP_W = $bits(mch_rsp_t);
  localparam int DATA_W = RSP_W + LINE_W;

  logic [SUBCH_PER_CHANNEL-1:0] sub_taken;
  logic                         err_taken;
  logic                         data_out;
  logic                         nodata_out;

  assign sub_taken  = sub_rsp_valid_i & rsp_sub_ready_o;
  assign err_taken  = ingress_rsp_err_valid_i && rsp_ingress_err_ready_o;
  assign data_out   = rsp_host_data_valid_o && host_rsp_data_ready_i;
  assign nodata_out = rsp_host_nodata_valid_o && host_rsp_nodata_ready_i;

  // Handshakes on both sides
  for (genvar sub = 0; sub < SUBCH_PER_CHANNEL; sub++) begin : g_sub
    sub_held_until_ready_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      sub_rsp_valid_i[sub] && !rsp_sub_ready_o[sub] |=>
          sub_rsp_valid_i[sub] && $stable(
        sub_rsp_i[sub]
    ) && $stable(
        sub_rsp_line_i[sub]
    ));
  end

  one_sub_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sub_taken));

  one_sub_offered_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rsp_sub_ready_o));

  err_held_until_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_rsp_err_valid_i && !rsp_ingress_err_ready_o |=>
        ingress_rsp_err_valid_i && $stable(
      ingress_rsp_err_i
  ));

  data_held_until_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_host_data_valid_o && !host_rsp_data_ready_i |=>
        rsp_host_data_valid_o && $stable(
      rsp_host_data_o
  ) && $stable(
      rsp_host_data_line_o
  ));

  nodata_held_until_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_host_nodata_valid_o && !host_rsp_nodata_ready_i |=>
        rsp_host_nodata_valid_o && $stable(
      rsp_host_nodata_o
  ));

  quiet_in_reset_a :
  assert property (@(posedge clk) !rst_n |->
    rsp_host_data_valid_o !== 1'b1 && rsp_host_nodata_valid_o !== 1'b1);

  // Completion pool occupancy from the ports
  int pool_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_count_q <= 0;
    end else begin
      pool_count_q <= pool_count_q + int'(arb_rsp_cpl_valid_i) - int'(rsp_arb_cpl_release_o);
    end
  end

  pool_never_overflows_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_rsp_cpl_valid_i |-> pool_count_q < NODATA_POOL);

  release_after_push_a :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_arb_cpl_release_o |-> pool_count_q > 0);

  // Nothing lost, duplicated or changed on the way
  logic [DATA_W-1:0] data_model_q[$];
  logic [ RSP_W-1:0] cpl_model_q [$];
  logic [ RSP_W-1:0] err_model_q [$];
  logic [DATA_W-1:0] data_head;
  logic [ RSP_W-1:0] cpl_head;
  logic [ RSP_W-1:0] err_head;
  logic              cpl_match;
  logic              err_match;

  always_comb begin
    data_head = '0;
    cpl_head  = '0;
    err_head  = '0;
    if (data_model_q.size() != 0) data_head = data_model_q[0];
    if (cpl_model_q.size() != 0) cpl_head = cpl_model_q[0];
    if (err_model_q.size() != 0) err_head = err_model_q[0];
    cpl_match = (cpl_model_q.size() != 0) && (rsp_host_nodata_o == cpl_head);
    err_match = (err_model_q.size() != 0) && (rsp_host_nodata_o == err_head);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_model_q.delete();
      cpl_model_q.delete();
      err_model_q.delete();
    end else begin
      if (data_out && data_model_q.size() != 0) begin
        void'(data_model_q.pop_front());
      end
      for (int sub = 0; sub < SUBCH_PER_CHANNEL; sub++) begin
        if (sub_taken[sub]) begin
          data_model_q.push_back({sub_rsp_i[sub], sub_rsp_line_i[sub]});
        end
      end
      if (nodata_out && cpl_match) begin
        void'(cpl_model_q.pop_front());
      end else if (nodata_out && err_match) begin
        void'(err_model_q.pop_front());
      end
      if (arb_rsp_cpl_valid_i) begin
        cpl_model_q.push_back(arb_rsp_cpl_i);
      end
      if (err_taken) begin
        err_model_q.push_back(ingress_rsp_err_i);
      end
    end
  end

  data_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_out |-> {rsp_host_data_o, rsp_host_data_line_o} == data_head);

  nodata_from_a_source_a :
  assert property (@(posedge clk) disable iff (!rst_n) nodata_out |-> cpl_match || err_match);

  // The ingress frees an error's slot on this pulse, so it must follow the
  // link taking that error and nothing else
  err_taken_reported_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_ingress_err_taken_o == $past(nodata_out && err_match && !cpl_match));

  err_taken_quiet_in_reset_a :
  assert property (@(posedge clk) !rst_n |-> rsp_ingress_err_taken_o !== 1'b1);

endmodule

bind mch_response mch_response_chk u_chk (.*);
