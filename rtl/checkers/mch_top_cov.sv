// Cover points seen at the ports and the register outputs of the top level
module mch_top_cov
  import mch_pkg::*;
#(
    parameter int NUM_HOSTS    = 16,
    parameter int NUM_CHANNELS = 2,
    localparam int NUM_PORTS   = NUM_CHANNELS,
    localparam int NUM_SUBCH   = NUM_CHANNELS * SUBCH_PER_CHANNEL
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic            [NUM_PORTS-1:0] host_mc_req_valid_i,
    input mch_req_t        [NUM_PORTS-1:0] host_mc_req_i,
    input logic            [NUM_PORTS-1:0] mc_host_rsp_data_valid_o,
    input mch_rsp_t        [NUM_PORTS-1:0] mc_host_rsp_data_o,
    input logic            [NUM_PORTS-1:0] host_mc_rsp_data_ready_i,
    input logic            [NUM_PORTS-1:0] mc_host_rsp_nodata_valid_o,
    input mch_rsp_t        [NUM_PORTS-1:0] mc_host_rsp_nodata_o,
    input logic            [NUM_PORTS-1:0] host_mc_rsp_nodata_ready_i,
    input mch_pool_cfg_t                   regs_pool,
    input mch_sub_status_t [NUM_SUBCH-1:0] sub_regs_status
);

  // Extent changes
  logic [POOL_EXTENTS-1:0] extent_valid;
  logic [POOL_EXTENTS-1:0] extent_valid_q;
  logic [POOL_EXTENTS-1:0][HOST_W-1:0] extent_host_q;
  logic [POOL_EXTENTS-1:0] reassigned;
  logic [NUM_SUBCH-1:0] idle;
  logic removed;

  for (genvar extent = 0; extent < POOL_EXTENTS; extent++) begin : g_extent
    assign extent_valid[extent] = regs_pool[extent].valid;
    assign reassigned[extent] = extent_valid_q[extent] && regs_pool[extent].valid
                                && (regs_pool[extent].host != extent_host_q[extent]);
  end

  for (genvar sub = 0; sub < NUM_SUBCH; sub++) begin : g_idle
    assign idle[sub] = sub_regs_status[sub].idle;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      extent_valid_q <= '0;
      extent_host_q  <= '0;
    end else begin
      extent_valid_q <= extent_valid;
      for (int extent = 0; extent < POOL_EXTENTS; extent++) begin
        extent_host_q[extent] <= regs_pool[extent].host;
      end
    end
  end

  assign removed = (extent_valid_q & ~extent_valid) != '0;

  c_extent_removed_while_queued :
  cover property (@(posedge clk) disable iff (!rst_n) removed && (idle != '1));

  c_granule_reassigned :
  cover property (@(posedge clk) disable iff (!rst_n) reassigned != '0);

  // Reset with traffic, and the first cycle after it
  logic busy_q;

  // No reset here, since the flop must still hold the traffic state from the
  // cycle before the reset was asserted.
  always_ff @(posedge clk) begin
    busy_q <= rst_n && (idle != '1);
  end

  c_reset_with_requests_in_flight :
  cover property (@(posedge clk) !rst_n && busy_q);

  c_request_first_cycle_after_reset :
  cover property (@(posedge clk) $rose(rst_n) ##1 (host_mc_req_valid_i != '0));

  // Per port
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic data_taken;
    logic nodata_taken;

    assign data_taken   = mc_host_rsp_data_valid_o[port] && host_mc_rsp_data_ready_i[port];
    assign nodata_taken = mc_host_rsp_nodata_valid_o[port] && host_mc_rsp_nodata_ready_i[port];

    c_read_ok :
    cover property (@(posedge clk) disable iff (!rst_n)
        data_taken && (mc_host_rsp_data_o[port].status == RSP_OK));

    c_read_poison :
    cover property (@(posedge clk) disable iff (!rst_n)
        data_taken && (mc_host_rsp_data_o[port].status == RSP_POISON));

    c_write_ok :
    cover property (@(posedge clk) disable iff (!rst_n)
        nodata_taken && (mc_host_rsp_nodata_o[port].status == RSP_OK));

    c_error_response :
    cover property (@(posedge clk) disable iff (!rst_n)
        nodata_taken && (mc_host_rsp_nodata_o[port].status == RSP_ERROR));

    c_data_held_by_link :
    cover property (@(posedge clk) disable iff (!rst_n)
        mc_host_rsp_data_valid_o[port] && !host_mc_rsp_data_ready_i[port]);

    c_nodata_held_by_link :
    cover property (@(posedge clk) disable iff (!rst_n)
        mc_host_rsp_nodata_valid_o[port] && !host_mc_rsp_nodata_ready_i[port]);

    c_opcode_3 :
    cover property (@(posedge clk) disable iff (!rst_n)
        host_mc_req_valid_i[port] && (host_mc_req_i[port].opcode == 2'd3));

    c_poisoned_full_write :
    cover property (@(posedge clk) disable iff (!rst_n)
        host_mc_req_valid_i[port] && host_mc_req_i[port].poison
        && (host_mc_req_i[port].opcode == OP_WRITE));

    c_poisoned_partial_write :
    cover property (@(posedge clk) disable iff (!rst_n)
        host_mc_req_valid_i[port] && host_mc_req_i[port].poison
        && (host_mc_req_i[port].opcode == OP_WRITE_PARTIAL));
  end

  // Parameter ends
  if (NUM_HOSTS == 1) begin : g_hosts_1
    c_last_host_request :
    cover property (@(posedge clk) disable iff (!rst_n)
        host_mc_req_valid_i[0] && (host_mc_req_i[0].host == HOST_W'(NUM_HOSTS - 1)));
  end

  if (NUM_HOSTS == 16) begin : g_hosts_16
    c_last_host_request :
    cover property (@(posedge clk) disable iff (!rst_n)
        host_mc_req_valid_i[0] && (host_mc_req_i[0].host == HOST_W'(NUM_HOSTS - 1)));
  end

  if (NUM_CHANNELS == 1) begin : g_channels_1
    c_last_channel_response :
    cover property (@(posedge clk) disable iff (!rst_n)
        mc_host_rsp_data_valid_o[NUM_PORTS-1] && host_mc_rsp_data_ready_i[NUM_PORTS-1]);
  end

  if (NUM_CHANNELS == 2) begin : g_channels_2
    c_last_channel_response :
    cover property (@(posedge clk) disable iff (!rst_n)
        mc_host_rsp_data_valid_o[NUM_PORTS-1] && host_mc_rsp_data_ready_i[NUM_PORTS-1]);
  end

endmodule

bind mch_top mch_top_cov #(
    .NUM_HOSTS   (NUM_HOSTS),
    .NUM_CHANNELS(NUM_CHANNELS)
) u_cov (.*);
