// One host port. A request is registered, takes a free slot in stage 1, where
// its address is decoded and its header and line are written into the RAM copy
// of its channel, and is judged by the pool check in stage 2. A request that
// passes is announced to the arbiters, one that fails waits in the error queue
// for its ERROR response. The slot is freed when the arbiter's registered grant
// reads it out or when the link takes its ERROR response, and the freed slot
// turns into a credit for its host.
module mch_ingress
  import mch_pkg::*;
#(
    parameter int NUM_HOSTS    = 16,
    parameter int NUM_CHANNELS = 2
) (
    input logic clk,
    input logic rst_n,

    // Link
    input  logic                     host_ingress_valid_i,
    input  mch_req_t                 host_ingress_req_i,
    input  logic     [   LINE_W-1:0] host_ingress_data_i,
    input  logic     [   MASK_W-1:0] host_ingress_byte_en_i,
    output logic     [NUM_HOSTS-1:0] ingress_host_credit_o,

    // Configuration
    input mch_pool_cfg_t    regs_ingress_pool_i,
    input mch_map_cfg_t     regs_ingress_map_i,
    input mch_ingress_cfg_t regs_ingress_cfg_i,

    // Arbiters
    output mch_ingress_new_t                                ingress_arb_new_o,
    input  mch_slot_sel_t    [NUM_CHANNELS-1:0]             arb_ingress_grant_i,
    output mch_ingress_hdr_t [NUM_CHANNELS-1:0]             ingress_arb_hdr_o,
    output logic             [NUM_CHANNELS-1:0][LINE_W-1:0] ingress_arb_data_o,
    output logic             [NUM_CHANNELS-1:0][MASK_W-1:0] ingress_arb_mask_o,

    // Error responses
    output logic     ingress_rsp_err_valid_o,
    output mch_rsp_t ingress_rsp_err_o,
    input  logic     rsp_ingress_err_ready_i,
    input  logic     rsp_ingress_err_taken_i,

    // Status
    output logic [MAX_HOSTS-1:0][CREDIT_W-1:0] ingress_regs_pending_o
);

  localparam int HDR_W = $bits(mch_ingress_hdr_t);
  localparam int ENTRY_W = HDR_W + MASK_W + LINE_W;
  localparam int ERR_W = SLOT_W + HOST_W + TAG_W;
  localparam int NUM_FREES = NUM_CHANNELS + 1;
  localparam int FREE_W = $clog2(NUM_FREES + 1);
  localparam int ERR_FREE = NUM_CHANNELS;
  localparam int ERR_COUNT_W = $clog2(INGRESS_SLOTS + 1);
  localparam int SENT_W = SLOT_W + HOST_W;
  localparam int SENT_DEPTH = 3;
  localparam int SENT_COUNT_W = $clog2(SENT_DEPTH + 1);

  // Request registers
  logic                  req_valid_s1;
  mch_req_t              req_s1;
  logic     [LINE_W-1:0] req_data_s1;
  logic     [MASK_W-1:0] req_mask_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_s1 <= 1'b0;
    end else if (req_valid_s1 || host_ingress_valid_i) begin
      req_valid_s1 <= host_ingress_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (host_ingress_valid_i) begin
      req_s1      <= host_ingress_req_i;
      req_data_s1 <= host_ingress_data_i;
      req_mask_s1 <= host_ingress_byte_en_i;
    end
  end

  // Free slot pick, the lowest free slot, registered because its encode and
  // its wide fan-out to the RAM copies did not fit behind the search. It is
  // found every cycle from the slots that stay busy, so a slot released now
  // is offered one cycle later. Its credit leaves later still.
  logic [INGRESS_SLOTS-1:0] slot_busy_q;
  logic [INGRESS_SLOTS-1:0] slot_busy_next;
  logic [INGRESS_SLOTS-1:0] slot_taken_next;
  logic [INGRESS_SLOTS-1:0] slot_free_next;
  logic [INGRESS_SLOTS-1:0] slot_first_free;
  logic [       SLOT_W-1:0] slot_first_index;
  logic                     slot_update;
  logic [INGRESS_SLOTS-1:0] slot_pick_onehot_q;
  logic [       SLOT_W-1:0] slot_pick_q;
  logic [INGRESS_SLOTS-1:0] slot_pick_onehot;
  logic [       SLOT_W-1:0] slot_pick;

  assign slot_taken_next = slot_busy_q | (req_valid_s1 ? slot_pick_onehot : '0);
  assign slot_free_next  = ~slot_taken_next;
  assign slot_first_free = slot_free_next & (~slot_free_next + INGRESS_SLOTS'(1));

  always_comb begin
    slot_first_index = '0;
    for (int slot = 0; slot < INGRESS_SLOTS; slot++) begin
      if (slot_first_free[slot]) begin
        slot_first_index = slot_first_index | SLOT_W'(slot);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_pick_onehot_q <= INGRESS_SLOTS'(1);
      slot_pick_q        <= '0;
    end else begin
      slot_pick_onehot_q <= slot_first_free;
      slot_pick_q        <= slot_first_index;
    end
  end

  assign slot_pick_onehot = slot_pick_onehot_q;
  assign slot_pick        = slot_pick_q;

  // Address decode
  logic             channel_s1;
  logic             subch_s1;
  mch_dram_addr_t   dram_s1;
  mch_ingress_hdr_t hdr_s1;
  logic             is_write_s1;
  logic             opcode_bad_s1;

  mch_addr_map #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_addr_map (
      .ingress_map_addr_i   (req_s1.addr),
      .regs_map_cfg_i       (regs_ingress_map_i),
      .map_ingress_channel_o(channel_s1),
      .map_ingress_subch_o  (subch_s1),
      .map_ingress_dram_o   (dram_s1)
  );

  assign hdr_s1 = '{
          host: req_s1.host,
          tag: req_s1.tag,
          opcode: req_s1.opcode,
          poison: req_s1.poison,
          subch: subch_s1,
          dram: dram_s1
      };
  assign is_write_s1 = (req_s1.opcode == OP_WRITE) || (req_s1.opcode == OP_WRITE_PARTIAL);
  assign opcode_bad_s1 = !is_write_s1 && (req_s1.opcode != OP_READ);

  // Request RAM, one copy per channel
  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_ram
    logic [ENTRY_W-1:0] read_entry;

    mch_ram_1r1w #(
        .WIDTH(ENTRY_W),
        .DEPTH(INGRESS_SLOTS)
    ) u_ram (
        .clk      (clk),
        .wr_en_i  (req_valid_s1 && (int'(channel_s1) == channel)),
        .wr_addr_i(slot_pick),
        .wr_data_i({hdr_s1, req_mask_s1, req_data_s1}),
        .rd_en_i  (arb_ingress_grant_i[channel].valid),
        .rd_addr_i(arb_ingress_grant_i[channel].slot),
        .rd_data_o(read_entry)
    );

    assign {ingress_arb_hdr_o[channel], ingress_arb_mask_o[channel], ingress_arb_data_o[channel]} =
        read_entry;
  end

  // Pool check
  logic pool_pass_s2;

  mch_pool_check u_pool_check (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_pool_cfg_i       (regs_ingress_pool_i),
      .ingress_pool_valid_i  (req_valid_s1),
      .ingress_pool_host_i   (req_s1.host),
      .ingress_pool_granule_i(req_s1.addr[ADDR_W-1:GRANULE_SHIFT]),
      .ingress_pool_write_i  (is_write_s1),
      .pool_ingress_pass_o   (pool_pass_s2)
  );

  // Stage 2 registers
  logic              req_valid_s2;
  logic [SLOT_W-1:0] slot_s2;
  logic [HOST_W-1:0] host_s2;
  logic [ TAG_W-1:0] tag_s2;
  logic              channel_s2;
  logic              subch_s2;
  logic              is_write_s2;
  logic              opcode_bad_s2;
  logic              pass_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_s2 <= 1'b0;
    end else if (req_valid_s2 || req_valid_s1) begin
      req_valid_s2 <= req_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid_s1) begin
      slot_s2       <= slot_pick;
      host_s2       <= req_s1.host;
      tag_s2        <= req_s1.tag;
      channel_s2    <= channel_s1;
      subch_s2      <= subch_s1;
      is_write_s2   <= is_write_s1;
      opcode_bad_s2 <= opcode_bad_s1;
    end
  end

  assign pass_s2 = pool_pass_s2 && !opcode_bad_s2;

  // Announce to the arbiters
  mch_ingress_new_t new_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_q <= '0;
    end else if (new_q.valid || req_valid_s2) begin
      new_q <= '{
          valid: req_valid_s2 && pass_s2,
          slot: slot_s2,
          host: host_s2,
          channel: channel_s2,
          subch: subch_s2,
          is_write: is_write_s2
      };
    end
  end

  assign ingress_arb_new_o = new_q;

  // Error queue. Every failed request holds a slot, so it never overflows.
  logic                   err_push;
  logic                   unused_err_push_ready;
  logic                   err_pop_valid;
  logic [      ERR_W-1:0] err_pop_data;
  logic [ERR_COUNT_W-1:0] unused_err_count;
  logic [     SLOT_W-1:0] err_slot;
  logic [     HOST_W-1:0] err_host;
  logic [      TAG_W-1:0] err_tag;
  logic                   err_handed;

  assign err_push = req_valid_s2 && !pass_s2;

  mch_fifo #(
      .WIDTH(ERR_W),
      .DEPTH(INGRESS_SLOTS)
  ) u_err_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(err_push),
      .push_data_i ({slot_s2, host_s2, tag_s2}),
      .push_ready_o(unused_err_push_ready),
      .pop_valid_o (err_pop_valid),
      .pop_data_o  (err_pop_data),
      .pop_ready_i (rsp_ingress_err_ready_i),
      .count_o     (unused_err_count)
  );

  assign {err_slot, err_host, err_tag} = err_pop_data;
  assign err_handed                    = err_pop_valid && rsp_ingress_err_ready_i;

  assign ingress_rsp_err_valid_o       = err_pop_valid;
  assign ingress_rsp_err_o             = '{host: err_host, tag: err_tag, status: RSP_ERROR};

  // Errors handed to the response unit. They wait in its output queue, in
  // order, until the link takes them. The taken pulse comes from a flop of
  // the response unit. Two can wait there, and a third is handed over in the
  // cycle in which the pulse of an earlier one arrives.
  logic                    unused_sent_push_ready;
  logic                    sent_valid;
  logic [      SLOT_W-1:0] sent_slot;
  logic [      HOST_W-1:0] sent_host;
  logic [SENT_COUNT_W-1:0] unused_sent_count;
  logic                    err_taken;

  mch_fifo #(
      .WIDTH(SENT_W),
      .DEPTH(SENT_DEPTH)
  ) u_sent_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid_i(err_handed),
      .push_data_i ({err_slot, err_host}),
      .push_ready_o(unused_sent_push_ready),
      .pop_valid_o (sent_valid),
      .pop_data_o  ({sent_slot, sent_host}),
      .pop_ready_i (rsp_ingress_err_taken_i),
      .count_o     (unused_sent_count)
  );

  assign err_taken = rsp_ingress_err_taken_i && sent_valid;

  // Slot release. The arbiters register their grants, so a grant arrives here
  // one cycle after it was made, in the cycle of its RAM read, and the slot
  // can be written again from the next cycle on. A taken error response
  // releases its slot one cycle after the pulse.
  mch_slot_sel_t              err_free_q;
  logic          [HOST_W-1:0] err_free_host_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_free_q      <= '0;
      err_free_host_q <= '0;
    end else if (err_free_q.valid || err_taken) begin
      err_free_q      <= '{valid: err_taken, slot: sent_slot};
      err_free_host_q <= sent_host;
    end
  end

  logic [       HOST_W-1:0]             slot_host_q   [INGRESS_SLOTS];
  logic [    NUM_FREES-1:0]             release_valid;
  logic [    NUM_FREES-1:0][SLOT_W-1:0] release_slot;
  logic [    NUM_FREES-1:0][HOST_W-1:0] release_host;
  logic [INGRESS_SLOTS-1:0]             release_mask;

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      release_valid[channel] = arb_ingress_grant_i[channel].valid;
      release_slot[channel]  = arb_ingress_grant_i[channel].slot;
      release_host[channel]  = slot_host_q[arb_ingress_grant_i[channel].slot];
    end
    release_valid[ERR_FREE] = err_free_q.valid;
    release_slot[ERR_FREE] = err_free_q.slot;
    release_host[ERR_FREE] = err_free_host_q;

    release_mask = '0;
    for (int free = 0; free < NUM_FREES; free++) begin
      if (release_valid[free]) begin
        release_mask[release_slot[free]] = 1'b1;
      end
    end
  end

  // Slot state
  assign slot_update    = req_valid_s1 || (release_mask != '0);
  assign slot_busy_next = (slot_busy_q & ~release_mask) | (req_valid_s1 ? slot_pick_onehot : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q <= '0;
    end else if (slot_update) begin
      slot_busy_q <= slot_busy_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < INGRESS_SLOTS; slot++) begin
      if (req_valid_s1 && slot_pick_onehot[slot]) begin
        slot_host_q[slot] <= req_s1.host;
      end
    end
  end

  // Credits
  logic [NUM_HOSTS-1:0][FREE_W-1:0] host_free;
  logic [   FREE_W-1:0]             free_total;

  always_comb begin
    host_free  = '0;
    free_total = '0;
    for (int free = 0; free < NUM_FREES; free++) begin
      free_total = free_total + FREE_W'(release_valid[free]);
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (release_valid[free] && int'(release_host[free]) == host) begin
          host_free[host] = host_free[host] + FREE_W'(1);
        end
      end
    end
  end

  mch_ingress_credit #(
      .NUM_HOSTS(NUM_HOSTS),
      .NUM_FREES(NUM_FREES)
  ) u_credit (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .regs_credit_cfg_i          (regs_ingress_cfg_i),
      .ingress_credit_free_i      (host_free),
      .ingress_credit_free_total_i(free_total),
      .credit_host_o              (ingress_host_credit_o)
  );

  // Pending requests per host. A grant leaves the count only once its insert
  // can show in the subchannel's idle flag, so STATUS.IDLE never reads set
  // while a request is between the arbiter and its queue. The grant reached
  // us one cycle after it was made.
  localparam int GRANT_LAG = ARB_INSERT_LAT;

  logic [GRANT_LAG-1:0][NUM_CHANNELS-1:0] grant_lag_valid_q;
  logic [GRANT_LAG-1:0][NUM_CHANNELS-1:0][HOST_W-1:0] grant_lag_host_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_lag_valid_q <= '0;
      grant_lag_host_q  <= '0;
    end else if (grant_lag_valid_q != '0 || release_valid[NUM_CHANNELS-1:0] != '0) begin
      grant_lag_valid_q[0] <= release_valid[NUM_CHANNELS-1:0];
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        grant_lag_host_q[0][channel] <= release_host[channel];
      end
      for (int stage = 1; stage < GRANT_LAG; stage++) begin
        grant_lag_valid_q[stage] <= grant_lag_valid_q[stage-1];
        grant_lag_host_q[stage]  <= grant_lag_host_q[stage-1];
      end
    end
  end

  logic [MAX_HOSTS-1:0][CREDIT_W-1:0] pending_q;

  for (genvar host = 0; host < MAX_HOSTS; host++) begin : g_pending
    if (host < NUM_HOSTS) begin : g_counter
      logic              accepted;
      logic [FREE_W-1:0] done;

      assign accepted = host_ingress_valid_i && int'(host_ingress_req_i.host) == host;

      always_comb begin
        done = FREE_W'(err_taken && int'(sent_host) == host);
        for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
          done = done + FREE_W'(grant_lag_valid_q[GRANT_LAG-1][channel]
                                && int'(grant_lag_host_q[GRANT_LAG-1][channel]) == host);
        end
      end

      logic [CREDIT_W-1:0] count_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= '0;
        end else if (accepted || done != '0) begin
          count_q <= count_q + CREDIT_W'(accepted) - CREDIT_W'(done);
        end
      end

      assign pending_q[host] = count_q;
    end else begin : g_absent
      assign pending_q[host] = '0;
    end
  end

  assign ingress_regs_pending_o = pending_q;

endmodule
