// Credit return of one port. We count, per host, the credits it owns (those
// held by the link plus the slots its requests hold) and, for the port, the
// slots that are neither held nor promised. When the free slots cover every
// host below its limit, each of them gets a credit in the same cycle,
// otherwise one host a cycle gets one in round-robin order.
module mch_ingress_credit
  import mch_pkg::*;
#(
    parameter  int NUM_HOSTS = 16,
    parameter  int NUM_FREES = 3,
    localparam int FREE_W    = $clog2(NUM_FREES + 1)
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  mch_ingress_cfg_t                             regs_credit_cfg_i,
    input  logic             [NUM_HOSTS-1:0][FREE_W-1:0] ingress_credit_free_i,
    input  logic             [   FREE_W-1:0]             ingress_credit_free_total_i,
    output logic             [NUM_HOSTS-1:0]             credit_host_o
);

  localparam int UNPROMISED_W = SLOT_W + 1;
  localparam int HOST_COUNT_W = $clog2(NUM_HOSTS + 1);
  localparam int HOST_INDEX_W = (NUM_HOSTS > 1) ? $clog2(NUM_HOSTS) : 1;

  logic [   NUM_HOSTS-1:0][CREDIT_W-1:0] owned_q;
  logic [UNPROMISED_W-1:0]               unpromised_q;
  logic [   NUM_HOSTS-1:0]               credit_q;

  // Hosts below their limit
  logic [   NUM_HOSTS-1:0]               below_limit;
  logic [HOST_COUNT_W-1:0]               below_count;
  logic                                  return_all;
  logic [   NUM_HOSTS-1:0]               rotate_request;
  logic [   NUM_HOSTS-1:0]               rotate_grant;
  logic                                  rotate_valid;
  logic [HOST_INDEX_W-1:0]               unused_rotate_index;
  logic [   NUM_HOSTS-1:0]               credit_return;
  logic [HOST_COUNT_W-1:0]               return_count;

  always_comb begin
    below_count = '0;
    for (int host = 0; host < NUM_HOSTS; host++) begin
      below_limit[host] = owned_q[host] < regs_credit_cfg_i.credits[host];
      below_count       = below_count + HOST_COUNT_W'(below_limit[host]);
    end
  end

  assign return_all     = UNPROMISED_W'(below_count) <= unpromised_q;
  assign rotate_request = (unpromised_q != '0) ? below_limit : '0;

  mch_rr_pick #(
      .N(NUM_HOSTS)
  ) u_rotate (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_i        (rotate_request),
      .advance_i    (!return_all),
      .grant_o      (rotate_grant),
      .grant_valid_o(rotate_valid),
      .grant_index_o(unused_rotate_index)
  );

  assign credit_return = return_all ? below_limit : rotate_grant;
  assign return_count  = return_all ? below_count : HOST_COUNT_W'(rotate_valid);

  // Counters
  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_owned
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owned_q[host] <= '0;
      end else if (credit_return[host] || ingress_credit_free_i[host] != '0) begin
        owned_q[host] <= owned_q[host] + CREDIT_W'(credit_return[host])
                         - CREDIT_W'(ingress_credit_free_i[host]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unpromised_q <= UNPROMISED_W'(INGRESS_SLOTS);
    end else if (return_count != '0 || ingress_credit_free_total_i != '0) begin
      unpromised_q <= unpromised_q - UNPROMISED_W'(return_count)
                      + UNPROMISED_W'(ingress_credit_free_total_i);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else if (credit_q != '0 || credit_return != '0) begin
      credit_q <= credit_return;
    end
  end

  assign credit_host_o = credit_q;

  if (NUM_HOSTS < MAX_HOSTS) begin : g_unused_hosts
    logic unused_credit_limits;

    assign unused_credit_limits = ^regs_credit_cfg_i.credits[MAX_HOSTS-1:NUM_HOSTS];
  end

endmodule
