// Checker for mch_ingress
module mch_ingress_chk
  import mch_pkg::*;
#(
    parameter int NUM_HOSTS    = 16,
    parameter int NUM_CHANNELS = 2
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              host_ingress_valid_i,
    input mch_req_t                                          host_ingress_req_i,
    input logic             [   NUM_HOSTS-1:0]               ingress_host_credit_o,
    input mch_ingress_cfg_t                                  regs_ingress_cfg_i,
    input mch_ingress_new_t                                  ingress_arb_new_o,
    input mch_slot_sel_t    [NUM_CHANNELS-1:0]               arb_ingress_grant_i,
    input logic                                              ingress_rsp_err_valid_o,
    input mch_rsp_t                                          ingress_rsp_err_o,
    input logic                                              rsp_ingress_err_ready_i,
    input logic                                              rsp_ingress_err_taken_i,
    input logic             [   MAX_HOSTS-1:0][CREDIT_W-1:0] ingress_regs_pending_o,

    // Internal
    input logic                                 req_valid_s1,
    input logic [INGRESS_SLOTS-1:0]             slot_busy_q,
    input logic [INGRESS_SLOTS-1:0]             slot_pick_onehot,
    input logic [       SLOT_W-1:0]             slot_pick,
    input logic [   NUM_CHANNELS:0]             release_valid,
    input logic [   NUM_CHANNELS:0][SLOT_W-1:0] release_slot,
    input logic                                 err_push,
    input logic                                 unused_err_push_ready,
    input logic [       SLOT_W-1:0]             err_slot,
    input logic                                 unused_sent_push_ready
);

  // Credits and slots rebuilt from the ports
  int                link_credit_q      [    MAX_HOSTS];
  int                held_q             [    MAX_HOSTS];
  logic              announced_q        [INGRESS_SLOTS];
  logic              announced_channel_q[INGRESS_SLOTS];
  logic [HOST_W-1:0] announced_host_q   [INGRESS_SLOTS];
  logic              err_handed;
  logic [SLOT_W-1:0] handed_slot_q      [$];
  logic [HOST_W-1:0] handed_host_q      [$];
  logic              taken_q;
  logic [SLOT_W-1:0] taken_slot_q;

  assign err_handed = ingress_rsp_err_valid_o && rsp_ingress_err_ready_i;

  // Errors handed to the response unit, until the link has taken them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handed_slot_q.delete();
      handed_host_q.delete();
      taken_q <= 1'b0;
    end else begin
      taken_q <= rsp_ingress_err_taken_i;
      if (handed_slot_q.size() != 0) begin
        taken_slot_q <= handed_slot_q[0];
      end
      if (rsp_ingress_err_taken_i && handed_slot_q.size() != 0) begin
        void'(handed_slot_q.pop_front());
        void'(handed_host_q.pop_front());
      end
      if (err_handed) begin
        handed_slot_q.push_back(err_slot);
        handed_host_q.push_back(ingress_rsp_err_o.host);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int host = 0; host < MAX_HOSTS; host++) begin
        link_credit_q[host] <= 0;
        held_q[host]        <= 0;
      end
      for (int slot = 0; slot < INGRESS_SLOTS; slot++) begin
        announced_q[slot] <= 1'b0;
      end
    end else begin
      for (int host = 0; host < NUM_HOSTS; host++) begin
        automatic int credit_change = int'(ingress_host_credit_o[host]);
        automatic int held_change = 0;
        if (host_ingress_valid_i && int'(host_ingress_req_i.host) == host) begin
          credit_change -= 1;
          held_change += 1;
        end
        if (rsp_ingress_err_taken_i && handed_host_q.size() != 0
            && int'(handed_host_q[0]) == host) begin
          held_change -= 1;
        end
        for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
          if (arb_ingress_grant_i[channel].valid
              && int'(announced_host_q[arb_ingress_grant_i[channel].slot]) == host) begin
            held_change -= 1;
          end
        end
        link_credit_q[host] <= link_credit_q[host] + credit_change;
        held_q[host]        <= held_q[host] + held_change;
      end
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (arb_ingress_grant_i[channel].valid) begin
          announced_q[arb_ingress_grant_i[channel].slot] <= 1'b0;
        end
      end
      if (ingress_arb_new_o.valid) begin
        announced_q[ingress_arb_new_o.slot]         <= 1'b1;
        announced_channel_q[ingress_arb_new_o.slot] <= ingress_arb_new_o.channel;
        announced_host_q[ingress_arb_new_o.slot]    <= ingress_arb_new_o.host;
      end
    end
  end

  int owned_total;

  always_comb begin
    owned_total = 0;
    for (int host = 0; host < NUM_HOSTS; host++) begin
      owned_total += link_credit_q[host] + held_q[host];
    end
  end

  // Link side
  request_host_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && host_ingress_valid_i |-> int'(host_ingress_req_i.host) < NUM_HOSTS);

  request_has_credit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && host_ingress_valid_i |-> link_credit_q[host_ingress_req_i.host] > 0);

  no_credit_in_reset_a :
  assert property (@(posedge clk) !rst_n |-> (|ingress_host_credit_o) !== 1'b1);

  promises_within_slots_a :
  assert property (@(posedge clk) disable iff (!rst_n) owned_total <= INGRESS_SLOTS);

  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_host
    credit_within_limit_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      ingress_host_credit_o[host] |->
          link_credit_q[host] + held_q[host] < int'($past(
        regs_ingress_cfg_i.credits[host]
    )));

    pending_covers_held_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      int'(ingress_regs_pending_o[host]) >= held_q[host]
      && int'(ingress_regs_pending_o[host]) <= INGRESS_SLOTS);
  end

  if (NUM_HOSTS < MAX_HOSTS) begin : g_absent
    absent_hosts_idle_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      ingress_regs_pending_o[MAX_HOSTS-1:NUM_HOSTS] == '0);
  end

  // Slots
  pick_free_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid_s1 |-> $onehot(
      slot_pick_onehot
  ) && !slot_busy_q[slot_pick]);

  for (genvar free = 0; free <= NUM_CHANNELS; free++) begin : g_release
    release_busy_slot_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      release_valid[free] |-> slot_busy_q[release_slot[free]]);

    for (genvar other = free + 1; other <= NUM_CHANNELS; other++) begin : g_pair
      release_distinct_a :
      assert property (@(posedge clk) disable iff (!rst_n)
        release_valid[free] && release_valid[other] |-> release_slot[free] != release_slot[other]);
    end
  end

  new_slot_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_arb_new_o.valid |-> slot_busy_q[ingress_arb_new_o.slot]
                                && !announced_q[ingress_arb_new_o.slot]);

  new_channel_exists_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_arb_new_o.valid |-> int'(ingress_arb_new_o.channel) < NUM_CHANNELS);

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_grant
    grant_announced_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      arb_ingress_grant_i[channel].valid |->
          announced_q[arb_ingress_grant_i[channel].slot]
          && int'(announced_channel_q[arb_ingress_grant_i[channel].slot]) == channel);
  end

  // Error responses
  err_queue_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) err_push |-> unused_err_push_ready);

  err_status_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_rsp_err_valid_o |-> ingress_rsp_err_o.status == RSP_ERROR);

  err_held_until_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingress_rsp_err_valid_o && !rsp_ingress_err_ready_i |=>
        ingress_rsp_err_valid_o && $stable(
      ingress_rsp_err_o
  ));

  sent_queue_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) err_handed |-> unused_sent_push_ready);

  err_taken_after_handed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_ingress_err_taken_i |-> handed_slot_q.size() != 0);

  // A failed request keeps its slot until the link has taken its ERROR, and
  // the slot is freed in the cycle after the taken pulse
  failed_slot_freed_when_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_valid[NUM_CHANNELS] |-> taken_q && release_slot[NUM_CHANNELS] == taken_slot_q);

  failed_slot_freed_after_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n) taken_q |-> release_valid[NUM_CHANNELS]);

  err_quiet_in_reset_a :
  assert property (@(posedge clk) !rst_n |->
    ingress_rsp_err_valid_o !== 1'b1 && ingress_arb_new_o.valid !== 1'b1);

endmodule

bind mch_ingress mch_ingress_chk #(
    .NUM_HOSTS   (NUM_HOSTS),
    .NUM_CHANNELS(NUM_CHANNELS)
) u_chk (.*);
