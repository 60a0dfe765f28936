// Checker for mch_host_arbiter
module mch_host_arbiter_chk
  import mch_pkg::*;
#(
    parameter int NUM_HOSTS = 16,
    parameter int NUM_PORTS = 2,
    parameter int QUEUE_DEPTH = 32,
    parameter int CHANNEL = 0,
    parameter int SLOTS = INGRESS_SLOTS,
    localparam int NUM_ENTRIES = NUM_PORTS * SLOTS,
    localparam int ENTRY_W = $clog2(NUM_ENTRIES),
    localparam int GROUPS = 2 * NUM_HOSTS,
    localparam int GROUP_W = $clog2(GROUPS),
    localparam int COUNT_W = $clog2(NUM_ENTRIES + 1),
    localparam int QUEUES = 2 * SUBCH_PER_CHANNEL,
    localparam int FREE_W = QIDX_W + 1,
    localparam int POOL_W = $clog2(NODATA_POOL + 1),
    localparam int PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_HOSTS-1:0][CREDIT_W-1:0] regs_cap_rd,
    input logic [NUM_HOSTS-1:0][CREDIT_W-1:0] regs_cap_wr,

    input mch_ingress_new_t [        NUM_PORTS-1:0] ingress_arb_new_i,
    input mch_slot_sel_t    [        NUM_PORTS-1:0] arb_ingress_grant_o,
    input mch_release_t     [SUBCH_PER_CHANNEL-1:0] sub_arb_release_i,
    input logic             [SUBCH_PER_CHANNEL-1:0] sub_arb_block_i,
    input mch_insert_t      [SUBCH_PER_CHANNEL-1:0] arb_sub_insert_o,
    input logic             [SUBCH_PER_CHANNEL-1:0] sub_arb_failed_i,
    input logic                                     rsp_arb_cpl_release_i,

    // Internal state
    input logic [NUM_PORTS-1:0]              arrival_valid,
    input logic [NUM_PORTS-1:0][ENTRY_W-1:0] arrival_entry,
    input logic [NUM_PORTS-1:0][GROUP_W-1:0] arrival_group,

    input logic               grant_valid_q,
    input logic [GROUP_W-1:0] grant_group_q,
    input logic [ENTRY_W-1:0] grant_entry_q,
    input logic               grant_write_q,
    input logic [ GROUPS-1:0] pick,

    input logic [   GROUPS-1:0][          COUNT_W-1:0]                    count_q,
    input logic [   QUEUES-1:0][           FREE_W-1:0]                    queue_free_q,
    input logic [NUM_HOSTS-1:0][SUBCH_PER_CHANNEL-1:0][1:0][CREDIT_W-1:0] held_q,
    input logic [   POOL_W-1:0]                                           pool_free_q,

    input logic [           GROUPS-1:0]      group_valid_q,
    input logic [           GROUPS-1:0]      group_write_q,
    input logic [           GROUPS-1:0]      group_aged_q,
    input logic [           GROUPS-1:0]      group_cap_two_q,
    input logic [           QUEUES-1:0][2:0] queue_room_q,
    input logic [                  2:0]      pool_room_q,
    input logic [SUBCH_PER_CHANNEL-1:0]      write_block_q,
    input logic [SUBCH_PER_CHANNEL-1:0]      block_q,

    input logic              read_valid_q,
    input logic [PORT_W-1:0] read_port_q
);

  localparam int RUN_W = $clog2(GROUPS + 1);
  localparam int CAP_MIN = 2;

  // The slot lists index arrays of NUM_ENTRIES with ENTRY_W bits
  if (NUM_ENTRIES != (1 << ENTRY_W)) begin : g_entries_check
    $error("NUM_PORTS * SLOTS must be a power of two");
  end

  // Header and line read of a port that exists
  read_port_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid_q |-> int'(read_port_q) < NUM_PORTS);

  // Requests waiting in the checker's own view, with their arrival order
  logic            [NUM_ENTRIES-1:0]              waiting_q;
  logic            [NUM_ENTRIES-1:0][GROUP_W-1:0] entry_group_q;
  logic            [NUM_ENTRIES-1:0]              entry_write_q;
  longint unsigned                                order_q       [NUM_ENTRIES];
  longint unsigned                                cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= 0;
    end else begin
      cycle_q <= cycle_q + 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else begin
      if (grant_valid_q) begin
        waiting_q[grant_entry_q] <= 1'b0;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (arrival_valid[p]) begin
          waiting_q[arrival_entry[p]]     <= 1'b1;
          entry_group_q[arrival_entry[p]] <= arrival_group[p];
          entry_write_q[arrival_entry[p]] <= ingress_arb_new_i[p].is_write;
          order_q[arrival_entry[p]]       <= cycle_q * NUM_PORTS + longint'(p);
        end
      end
    end
  end

  // Single grant, of a waiting request only
  logic [NUM_PORTS-1:0] port_grant;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign port_grant[p] = arb_ingress_grant_o[p].valid;

    new_slot_free_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      arrival_valid[p] |-> !waiting_q[arrival_entry[p]]
                           || (grant_valid_q && (grant_entry_q == arrival_entry[p])));
  end

  single_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(port_grant));

  granted_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid_q |-> waiting_q[grant_entry_q]);

  grant_kind_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid_q |-> (entry_group_q[grant_entry_q] == grant_group_q)
                      && (entry_write_q[grant_entry_q] == grant_write_q));

  // Group order
  logic older_waits;

  always_comb begin
    older_waits = 1'b0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (waiting_q[e] && (entry_group_q[e] == grant_group_q)
          && (order_q[e] < order_q[grant_entry_q])) begin
        older_waits = 1'b1;
      end
    end
  end

  group_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid_q |-> !older_waits);

  // Count conservation against the checker's own tally
  logic [GROUPS-1:0][COUNT_W-1:0] waiting_count;

  always_comb begin
    waiting_count = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (waiting_q[e]) begin
        waiting_count[entry_group_q[e]] = waiting_count[entry_group_q[e]] + COUNT_W'(1);
      end
    end
  end

  int in_queue_q[QUEUES];
  int held_count_q[NUM_HOSTS][SUBCH_PER_CHANNEL][2];
  int pool_used_q;
  mch_release_t [SUBCH_PER_CHANNEL-1:0] release_d_q;
  logic completion_release_d_q;

  // A write inserted into a failed subchannel is given back at its insert
  logic [SUBCH_PER_CHANNEL-1:0] failed_write_d_q;
  logic [SUBCH_PER_CHANNEL-1:0][HOST_W-1:0] failed_host_d_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_d_q            <= '0;
      completion_release_d_q <= 1'b0;
      failed_write_d_q       <= '0;
      failed_host_d_q        <= '0;
    end else begin
      release_d_q            <= sub_arb_release_i;
      completion_release_d_q <= rsp_arb_cpl_release_i;
      for (int s = 0; s < SUBCH_PER_CHANNEL; s++) begin
        failed_write_d_q[s] <= arb_sub_insert_o[s].valid && arb_sub_insert_o[s].is_write
                               && sub_arb_failed_i[s];
        failed_host_d_q[s]  <= arb_sub_insert_o[s].host;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < QUEUES; q++) begin
        in_queue_q[q] <= 0;
      end
      for (int h = 0; h < NUM_HOSTS; h++) begin
        for (int s = 0; s < SUBCH_PER_CHANNEL; s++) begin
          held_count_q[h][s][0] <= 0;
          held_count_q[h][s][1] <= 0;
        end
      end
      pool_used_q <= 0;
    end else begin
      for (int q = 0; q < QUEUES; q++) begin
        automatic int s = q / 2;
        automatic int k = q % 2;
        automatic int next = in_queue_q[q];
        if (grant_valid_q && (int'(entry_group_q[grant_entry_q] % 2) == s)
            && (int'(entry_write_q[grant_entry_q]) == k)) begin
          next++;
        end
        if ((k == 0) ? release_d_q[s].rd_valid : release_d_q[s].wr_valid) begin
          next--;
        end
        if ((k == 1) && failed_write_d_q[s]) begin
          next--;
        end
        in_queue_q[q] <= next;
      end
      for (int h = 0; h < NUM_HOSTS; h++) begin
        for (int s = 0; s < SUBCH_PER_CHANNEL; s++) begin
          for (int k = 0; k < 2; k++) begin
            automatic int next = held_count_q[h][s][k];
            if (grant_valid_q && (int'(entry_group_q[grant_entry_q]) == 2 * h + s)
                && (int'(entry_write_q[grant_entry_q]) == k)) begin
              next++;
            end
            if ((k == 0) ? release_d_q[s].rd_valid && (int'(release_d_q[s].rd_host) == h)
                         : release_d_q[s].wr_valid && (int'(release_d_q[s].wr_host) == h)) begin
              next--;
            end
            if ((k == 1) && failed_write_d_q[s] && (int'(failed_host_d_q[s]) == h)) begin
              next--;
            end
            held_count_q[h][s][k] <= next;
          end
        end
      end
      pool_used_q <= pool_used_q + int'(grant_valid_q && entry_write_q[grant_entry_q])
                     - int'(completion_release_d_q);
    end
  end

  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    localparam int ENTRIES = (q % 2 == 0) ? QUEUE_DEPTH : QUEUE_DEPTH - 1;

    queue_conserved_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      int'(queue_free_q[q]) + in_queue_q[q] == ENTRIES);

    queue_not_below_zero_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid_q && ({grant_group_q[0], grant_write_q} == 2'(q)) |-> queue_free_q[q] != '0);
  end

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    for (genvar s = 0; s < SUBCH_PER_CHANNEL; s++) begin : g_subch
      for (genvar k = 0; k < 2; k++) begin : g_kind
        logic [CREDIT_W-1:0] cap;

        assign cap = (k == 0) ? regs_cap_rd[h] : regs_cap_wr[h];

        held_conserved_a :
        assert property (@(posedge clk) disable iff (!rst_n)
          int'(held_q[h][s][k]) == held_count_q[h][s][k]);

        cap_not_exceeded_a :
        assert property (@(posedge clk) disable iff (!rst_n)
          grant_valid_q && (grant_group_q == GROUP_W'(2 * h + s)) && (grant_write_q == 1'(k))
            |-> held_q[h][s][k] < cap);

        // The register file never delivers a cap below 2
        if (s == 0) begin : g_cap
          cap_in_range_a :
          assert property (@(posedge clk) disable iff (!rst_n) int'(cap) >= CAP_MIN);
        end
      end
    end
  end

  // Subchannel block: no pick while the registered block is set, so a block
  // in cycle t leaves only the three grants already in flight to insert
  for (genvar s = 0; s < SUBCH_PER_CHANNEL; s++) begin : g_block
    logic [GROUPS-1:0] of_subch;

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      assign of_subch[g] = (g % 2 == s);
    end

    no_pick_while_blocked_a :
    assert property (@(posedge clk) disable iff (!rst_n) block_q[s] |-> (pick & of_subch) == '0);

    no_insert_after_block_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      sub_arb_block_i[s] |-> ##WR_BLOCK_LEAD !arb_sub_insert_o[s].valid);
  end

  pool_conserved_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(pool_free_q) + pool_used_q == NODATA_POOL);

  pool_not_below_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid_q && grant_write_q |-> pool_free_q != '0);

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    localparam int SUBCH = g % 2;

    group_count_a :
    assert property (@(posedge clk) disable iff (!rst_n) count_q[g] == waiting_count[g]);

    // Age bound: a ready group is picked within G cycles
    logic             ready;
    logic [RUN_W-1:0] run_q;

    assign ready = group_valid_q[g] && group_aged_q[g] && group_cap_two_q[g] && !block_q[SUBCH]
                   && queue_room_q[{1'(SUBCH), group_write_q[g]}][2]
                   && (!group_write_q[g] || (pool_room_q[2] && !write_block_q[SUBCH]))
                   && !(grant_valid_q && (grant_group_q == GROUP_W'(g)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        run_q <= '0;
      end else begin
        run_q <= (ready && !pick[g]) ? run_q + RUN_W'(1) : '0;
      end
    end

    age_bound_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      ready && !pick[g] |-> run_q < RUN_W'(GROUPS - 1));
  end

endmodule

bind mch_host_arbiter mch_host_arbiter_chk #(
    .NUM_HOSTS  (NUM_HOSTS),
    .NUM_PORTS  (NUM_PORTS),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .CHANNEL    (CHANNEL),
    .SLOTS      (SLOTS)
) u_chk (
    .regs_cap_rd(regs_arb_cfg_i.cap_rd[NUM_HOSTS-1:0]),
    .regs_cap_wr(regs_arb_cfg_i.cap_wr[NUM_HOSTS-1:0]),
    .pick       (u_select.group_pick),
    .*
);
