// Checker for mch_host_arbiter
module mch_host_arbiter_chk
  import mch_pkg::*;
#(
    parameter int NUM_HOSTS = 16,
    parameter int NUM_PORTS = 2,
    parameter int QUEUE_DEPTH = 32,
    parameter int CHANNEL = 0,
    localparam int NUM_ENTRIES = NUM_PORTS * INGRESS_SLOTS,
    localparam int HOST_INDEX_W = (NUM_HOSTS > 1) ? $clog2(NUM_HOSTS) : 1,
    localparam int PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    localparam int FREE_W = QIDX_W + 1,
    localparam int POOL_W = $clog2(NODATA_POOL + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic             [    AGE_W-1:0]               regs_age_limit,
    input logic             [NUM_HOSTS-1:0][CREDIT_W-1:0] regs_cap_rd,
    input logic             [NUM_HOSTS-1:0][CREDIT_W-1:0] regs_cap_wr,
    input mch_ingress_new_t [NUM_PORTS-1:0]               ingress_arb_new_i,
    input mch_slot_sel_t    [NUM_PORTS-1:0]               arb_ingress_grant_o,
    input mch_ingress_hdr_t [NUM_PORTS-1:0]               ingress_arb_hdr_i,
    input logic             [NUM_PORTS-1:0][  LINE_W-1:0] ingress_arb_data_i,
    input logic             [NUM_PORTS-1:0][  MASK_W-1:0] ingress_arb_mask_i,

    input mch_insert_t [SUBCH_PER_CHANNEL-1:0] arb_sub_insert_o,
    input logic        [           LINE_W-1:0] arb_sub_wdata_o,
    input logic        [           MASK_W-1:0] arb_sub_wmask_o,
    input logic        [SUBCH_PER_CHANNEL-1:0] sub_arb_wr_block_i,
    input logic        [SUBCH_PER_CHANNEL-1:0] sub_arb_failed_i,

    input logic     arb_rsp_cpl_valid_o,
    input mch_rsp_t arb_rsp_cpl_o,

    // Internal state
    input logic [      NUM_ENTRIES-1:0]                                  entry_insert,
    input logic [      NUM_ENTRIES-1:0]                                  entry_valid_q,
    input logic [      NUM_ENTRIES-1:0][HOST_INDEX_W-1:0]                entry_host_q,
    input logic [      NUM_ENTRIES-1:0]                                  entry_subch_q,
    input logic [      NUM_ENTRIES-1:0]                                  entry_write_q,
    input logic [      NUM_ENTRIES-1:0]                                  entry_aged_q,
    input logic [      NUM_ENTRIES-1:0]                                  grant,
    input logic                                                          grant_valid,
    input logic [SUBCH_PER_CHANNEL-1:0][             1:0][NUM_HOSTS-1:0] grant_queue_host,
    input logic                                                          grant_write,

    input logic [SUBCH_PER_CHANNEL-1:0][1:0][FREE_W-1:0] queue_free_q,
    input logic [NUM_HOSTS-1:0][SUBCH_PER_CHANNEL-1:0][1:0][CREDIT_W-1:0] host_held_q,
    input logic [POOL_W-1:0] pool_free_q,
    input mch_release_t [SUBCH_PER_CHANNEL-1:0] release_q,
    input logic completion_release_q,
    input logic [NUM_ENTRIES-1:0] select_candidate
);

  localparam int AGED_FLAG_LAG = 1;

  // Host and subchannel of the grant
  logic [HOST_INDEX_W-1:0] grant_host;
  logic                    grant_subch;

  always_comb begin
    grant_host  = '0;
    grant_subch = 1'b0;
    for (int s = 0; s < SUBCH_PER_CHANNEL; s++) begin
      for (int k = 0; k < 2; k++) begin
        for (int h = 0; h < NUM_HOSTS; h++) begin
          if (grant_queue_host[s][k][h]) begin
            grant_host  = grant_host | HOST_INDEX_W'(h);
            grant_subch = grant_subch | 1'(s);
          end
        end
      end
    end
  end

  // Grants, registered on their way to the ingress
  logic [NUM_PORTS-1:0] port_grant;
  logic [   PORT_W-1:0] grant_port;

  always_comb begin
    grant_port = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (|grant[p*INGRESS_SLOTS+:INGRESS_SLOTS]) begin
        grant_port = grant_port | PORT_W'(p);
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign port_grant[p] = arb_ingress_grant_o[p].valid;

    grant_sent_next_cycle_a :
    assert property (@(posedge clk) disable iff (!rst_n) arb_ingress_grant_o[p].valid == $past(
        |grant[p*INGRESS_SLOTS+:INGRESS_SLOTS]
    ));

    grant_slot_sent_a :
    assert property (@(posedge clk) disable iff (!rst_n) arb_ingress_grant_o[p].valid |-> $past(
        grant[p*INGRESS_SLOTS+:INGRESS_SLOTS]
    ) == (INGRESS_SLOTS'(1) << arb_ingress_grant_o[p].slot));

    new_channel_kept_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      |entry_insert[p*INGRESS_SLOTS+:INGRESS_SLOTS] ==
        (ingress_arb_new_i[p].valid && ingress_arb_new_i[p].channel == 1'(CHANNEL)));

    new_host_in_range_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      ingress_arb_new_i[p].valid |-> int'(ingress_arb_new_i[p].host) < NUM_HOSTS);

    write_data_follows_grant_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      (|grant[p*INGRESS_SLOTS+:INGRESS_SLOTS]) && grant_write |-> ##ARB_INSERT_LAT
        arb_sub_wdata_o == $past(
        ingress_arb_data_i[p]
    ) && arb_sub_wmask_o == $past(
        ingress_arb_mask_i[p]
    ));
  end

  one_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(port_grant));

  grant_vector_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      grant
  ) && grant_valid == (grant != '0));

  // The counts take the grant as queue and host
  grant_queue_host_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      grant_queue_host
  ) && grant_valid == (grant_queue_host != '0) &&
      (grant_valid -> grant_queue_host[grant_subch][grant_write][grant_host]));

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_entry
    grant_entry_queue_host_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      grant[e] |-> grant_queue_host[entry_subch_q[e]][entry_write_q[e]][entry_host_q[e]]);

    insert_into_free_slot_a :
    assert property (@(posedge clk) disable iff (!rst_n) entry_insert[e] |-> !entry_valid_q[e]);

    grant_of_waiting_slot_a :
    assert property (@(posedge clk) disable iff (!rst_n) grant[e] |-> entry_valid_q[e]);
  end

  // Header of the granted slot matches its descriptor, read two cycles later
  header_matches_a :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> ##2 ingress_arb_hdr_i[$past(
      grant_port, 2
  )].host == HOST_W'($past(
      grant_host, 2
  )) && ingress_arb_hdr_i[$past(
      grant_port, 2
  )].subch == $past(
      grant_subch, 2
  ) && (ingress_arb_hdr_i[$past(
      grant_port, 2
  )].opcode != OP_READ) == $past(
      grant_write, 2
  ));

  // Insert ARB_INSERT_LAT cycles after the grant
  for (genvar s = 0; s < SUBCH_PER_CHANNEL; s++) begin : g_insert
    insert_follows_grant_a :
    assert property (@(posedge clk) disable iff (!rst_n) arb_sub_insert_o[s].valid == $past(
        grant_valid && grant_subch == 1'(s), ARB_INSERT_LAT
    ));

    insert_kind_and_host_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      arb_sub_insert_o[s].valid |->
        arb_sub_insert_o[s].is_write == $past(
        grant_write, ARB_INSERT_LAT
    ) && arb_sub_insert_o[s].host == HOST_W'($past(
        grant_host, ARB_INSERT_LAT
    )) && (!arb_sub_insert_o[s].partial || arb_sub_insert_o[s].is_write));

    write_block_honoured_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      arb_sub_insert_o[s].valid && arb_sub_insert_o[s].is_write |->
        !$past(
        sub_arb_wr_block_i[s], WR_BLOCK_LEAD
    ));
  end

  completion_at_write_insert_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_rsp_cpl_valid_o == ((arb_sub_insert_o[0].valid || arb_sub_insert_o[1].valid) &&
                            arb_sub_insert_o[0].is_write));

  completion_fields_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_rsp_cpl_valid_o |->
      arb_rsp_cpl_o.status == ((arb_sub_insert_o[1].valid ? sub_arb_failed_i[1] : sub_arb_failed_i[0])
                               ? RSP_ERROR : RSP_OK) &&
      arb_rsp_cpl_o.host == arb_sub_insert_o[0].host &&
      arb_rsp_cpl_o.tag == arb_sub_insert_o[0].tag);

  // Counters
  for (genvar s = 0; s < SUBCH_PER_CHANNEL; s++) begin : g_queue
    for (genvar k = 0; k < 2; k++) begin : g_kind
      localparam int INITIAL = (k == 0) ? QUEUE_DEPTH : QUEUE_DEPTH - 1;
      logic taken;
      logic returned;

      assign taken = grant_valid && grant_subch == 1'(s) && grant_write == 1'(k);
      assign returned = (k == 0) ? release_q[s].rd_valid : release_q[s].wr_valid;

      queue_no_underflow_a :
      assert property (@(posedge clk) disable iff (!rst_n) taken |-> queue_free_q[s][k] != '0);

      queue_no_overflow_a :
      assert property (@(posedge clk) disable iff (!rst_n)
        returned |-> queue_free_q[s][k] < FREE_W'(INITIAL));

      queue_bound_a :
      assert property (@(posedge clk) disable iff (!rst_n) queue_free_q[s][k] <= FREE_W'(INITIAL));
    end
  end

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    for (genvar s = 0; s < SUBCH_PER_CHANNEL; s++) begin : g_subch
      for (genvar k = 0; k < 2; k++) begin : g_kind
        logic                taken;
        logic                returned;
        logic [CREDIT_W-1:0] cap;

        assign taken = grant_valid && grant_host == HOST_INDEX_W'(h) &&
                       grant_subch == 1'(s) && grant_write == 1'(k);
        assign returned = (k == 0) ?
            release_q[s].rd_valid && release_q[s].rd_host == HOST_W'(h) :
            release_q[s].wr_valid && release_q[s].wr_host == HOST_W'(h);
        assign cap = (k == 0) ? regs_cap_rd[h] : regs_cap_wr[h];

        // The flags are one cycle old, so a cap changed in that cycle is exempt
        cap_respected_a :
        assert property (@(posedge clk) disable iff (!rst_n) taken && $stable(
            cap
        ) |-> host_held_q[h][s][k] < cap);

        held_no_underflow_a :
        assert property (@(posedge clk) disable iff (!rst_n)
          returned |-> host_held_q[h][s][k] != '0);

        held_no_overflow_a :
        assert property (@(posedge clk) disable iff (!rst_n) taken |-> host_held_q[h][s][k] != '1);
      end
    end
  end

  pool_no_underflow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid && grant_write |-> pool_free_q != '0);

  pool_no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    completion_release_q |-> pool_free_q < POOL_W'(NODATA_POOL));

  // Arrival order kept by the checker itself
  longint unsigned arrival_q[NUM_ENTRIES];
  longint unsigned arrival_count_q;
  logic [NUM_ENTRIES-1:0] order_broken;
  logic [AGE_W:0] limit_q[NUM_ENTRIES];
  int unsigned waited_q[NUM_ENTRIES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_count_q <= 0;
    end else begin
      arrival_count_q <= arrival_count_q + longint'(NUM_PORTS);
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (entry_insert[e]) begin
          arrival_q[e] <= arrival_count_q + longint'(e) / longint'(INGRESS_SLOTS);
          limit_q[e]   <= {1'b0, regs_age_limit};
          waited_q[e]  <= 1;
        end else if (entry_valid_q[e]) begin
          waited_q[e] <= waited_q[e] + 1;
        end
      end
    end
  end

  always_comb begin
    order_broken = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      for (int j = 0; j < NUM_ENTRIES; j++) begin
        if (grant[e] && entry_valid_q[j] && j != e && entry_host_q[j] == entry_host_q[e] &&
            entry_subch_q[j] == entry_subch_q[e] && arrival_q[j] < arrival_q[e]) begin
          order_broken[e] = 1'b1;
        end
      end
    end
  end

  // Granted entry aged and not younger than the given entry. Entries that
  // arrived in the same cycle on different ports count as the same age.
  logic [NUM_ENTRIES-1:0] aged_grant_not_younger;

  always_comb begin
    aged_grant_not_younger = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      for (int j = 0; j < NUM_ENTRIES; j++) begin
        if (grant[j] && entry_aged_q[j]
            && (arrival_q[j] / longint'(NUM_PORTS) <= arrival_q[e] / longint'(NUM_PORTS))) begin
          aged_grant_not_younger[e] = 1'b1;
        end
      end
    end
  end

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_order
    host_subch_order_a :
    assert property (@(posedge clk) disable iff (!rst_n) !order_broken[e]);

    // An entry past its age limit is flagged within a fixed lag
    aged_flag_in_time_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      entry_valid_q[e] && !entry_insert[e] && waited_q[e] > int'(limit_q[e]) + AGED_FLAG_LAG
        |-> entry_aged_q[e]);

    // Age bound: an eligible entry past its age limit is granted, or an aged
    // entry at least as old is granted ahead of it
    aged_granted_first_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      entry_valid_q[e] && !entry_insert[e] && waited_q[e] > int'(limit_q[e]) + AGED_FLAG_LAG
        && select_candidate[e] |-> grant[e] || aged_grant_not_younger[e]);
  end

endmodule

bind mch_host_arbiter mch_host_arbiter_chk #(
    .NUM_HOSTS  (NUM_HOSTS),
    .NUM_PORTS  (NUM_PORTS),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .CHANNEL    (CHANNEL)
) u_chk (
    .regs_age_limit  (regs_arb_cfg_i.age_limit),
    .regs_cap_rd     (regs_arb_cfg_i.cap_rd[NUM_HOSTS-1:0]),
    .regs_cap_wr     (regs_arb_cfg_i.cap_wr[NUM_HOSTS-1:0]),
    .select_candidate(u_select.candidate),
    .*
);
