// Host arbiter of one channel. The requests of each host and subchannel (a
// group) are kept in arrival order as a linked list over the channel's
// ingress slots, so every group's oldest request is a register. Stage 1
// registers per group whether its head could go, stage 2 (mch_arb_select)
// picks one head, and the lists, counts and deficits move from the registered
// grant. The header and line come back from the ingress one cycle after the
// grant reaches it, and the insert follows three cycles after the pick.
module mch_host_arbiter
  import mch_pkg::*;
#(
    parameter int NUM_HOSTS   = 16,
    parameter int NUM_PORTS   = 2,
    parameter int QUEUE_DEPTH = 32,
    parameter int CHANNEL     = 0,
    parameter int SLOTS       = INGRESS_SLOTS
) (
    input logic clk,
    input logic rst_n,

    input mch_arb_cfg_t regs_arb_cfg_i,

    // Ingress
    input  mch_ingress_new_t [NUM_PORTS-1:0]             ingress_arb_new_i,
    output mch_slot_sel_t    [NUM_PORTS-1:0]             arb_ingress_grant_o,
    input  mch_ingress_hdr_t [NUM_PORTS-1:0]             ingress_arb_hdr_i,
    input  logic             [NUM_PORTS-1:0][LINE_W-1:0] ingress_arb_data_i,
    input  logic             [NUM_PORTS-1:0][MASK_W-1:0] ingress_arb_mask_i,

    // Subchannels
    output mch_insert_t  [SUBCH_PER_CHANNEL-1:0] arb_sub_insert_o,
    output logic         [           LINE_W-1:0] arb_sub_wdata_o,
    output logic         [           MASK_W-1:0] arb_sub_wmask_o,
    input  mch_release_t [SUBCH_PER_CHANNEL-1:0] sub_arb_release_i,
    input  logic         [SUBCH_PER_CHANNEL-1:0] sub_arb_wr_block_i,
    input  logic         [SUBCH_PER_CHANNEL-1:0] sub_arb_block_i,
    input  logic         [SUBCH_PER_CHANNEL-1:0] sub_arb_failed_i,

    // Write completions
    output logic     arb_rsp_cpl_valid_o,
    output mch_rsp_t arb_rsp_cpl_o,
    input  logic     rsp_arb_cpl_release_i
);

  localparam int NUM_ENTRIES = NUM_PORTS * SLOTS;
  localparam int SLOT_INDEX_W = $clog2(SLOTS);
  localparam int ENTRY_W = $clog2(NUM_ENTRIES);
  localparam int HOST_INDEX_W = (NUM_HOSTS > 1) ? $clog2(NUM_HOSTS) : 1;
  localparam int PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int GROUPS = 2 * NUM_HOSTS;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int COUNT_W = $clog2(NUM_ENTRIES + 1);
  localparam int QUEUES = 2 * SUBCH_PER_CHANNEL;
  localparam int KINDS = 2;  // index 0 read, 1 write
  localparam int ROOM_LEVELS = 3;
  localparam int FREE_W = QIDX_W + 1;
  localparam int POOL_W = $clog2(NODATA_POOL + 1);
  localparam logic [FREE_W-1:0] READ_ENTRIES = FREE_W'(QUEUE_DEPTH);
  localparam logic [FREE_W-1:0] WRITE_ENTRIES = FREE_W'(QUEUE_DEPTH - 1);

  // New requests of this channel
  logic [NUM_PORTS-1:0]              arrival_valid;
  logic [NUM_PORTS-1:0][ENTRY_W-1:0] arrival_entry;
  logic [NUM_PORTS-1:0][GROUP_W-1:0] arrival_group;
  logic [NUM_PORTS-1:0][ GROUPS-1:0] arrival_to_group;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_arrival
    logic [HOST_INDEX_W-1:0] host;

    assign host = ingress_arb_new_i[p].host[HOST_INDEX_W-1:0];
    assign arrival_valid[p] = ingress_arb_new_i[p].valid
                              && (ingress_arb_new_i[p].channel == 1'(CHANNEL));
    assign arrival_entry[p] = ENTRY_W'(p * SLOTS)
                              + ENTRY_W'(ingress_arb_new_i[p].slot[SLOT_INDEX_W-1:0]);
    assign arrival_group[p] = GROUP_W'({host, ingress_arb_new_i[p].subch});

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      assign arrival_to_group[p][g] = arrival_valid[p] && (arrival_group[p] == GROUP_W'(g));
    end
  end

  // Pick and registered grant from stage 2
  logic               pick_valid;
  logic [ENTRY_W-1:0] pick_entry;
  logic               grant_valid_q;
  logic [GROUP_W-1:0] grant_group_q;
  logic [ENTRY_W-1:0] grant_entry_q;
  logic               grant_write_q;
  logic [ GROUPS-1:0] grant_hit;

  for (genvar g = 0; g < GROUPS; g++) begin : g_hit
    assign grant_hit[g] = grant_valid_q && (grant_group_q == GROUP_W'(g));
  end

  // Per slot: next younger request of the group, kind and age
  logic [NUM_ENTRIES-1:0][ENTRY_W-1:0] next_q;
  logic [NUM_ENTRIES-1:0]              write_q;
  logic [NUM_ENTRIES-1:0][  AGE_W-1:0] age_left_q;
  logic [NUM_ENTRIES-1:0]              slot_aged;

  // Per group: oldest, second oldest and youngest slot and length. The
  // second has a register of its own so that the flags of the next head never
  // wait for a read of next_q through the grant.
  logic [     GROUPS-1:0][ENTRY_W-1:0] head_q;
  logic [     GROUPS-1:0][ENTRY_W-1:0] second_q;
  logic [     GROUPS-1:0][ENTRY_W-1:0] tail_q;
  logic [     GROUPS-1:0][COUNT_W-1:0] count_q;
  logic [     GROUPS-1:0][ENTRY_W-1:0] head_after;
  logic [     GROUPS-1:0][COUNT_W-1:0] count_after;
  logic [     GROUPS-1:0]              left_after;

  // Both links of a cycle, port 0 first
  logic [  NUM_PORTS-1:0]              link_valid;
  logic [  NUM_PORTS-1:0][ENTRY_W-1:0] link_from;

  for (genvar g = 0; g < GROUPS; g++) begin : g_after
    assign head_after[g]  = grant_hit[g] ? second_q[g] : head_q[g];
    assign count_after[g] = count_q[g] - COUNT_W'(grant_hit[g]);
    assign left_after[g]  = (count_after[g] != '0);
  end

  always_comb begin
    link_valid = '0;
    link_from  = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int g = 0; g < GROUPS; g++) begin
        if (arrival_to_group[p][g] && left_after[g]) begin
          link_valid[p] = 1'b1;
          link_from[p]  = link_from[p] | tail_q[g];
        end
      end
      for (int earlier = 0; earlier < p; earlier++) begin
        if (arrival_valid[p] && arrival_valid[earlier]
            && (arrival_group[p] == arrival_group[earlier])) begin
          link_valid[p] = 1'b1;
          link_from[p]  = arrival_entry[earlier];
        end
      end
    end
  end

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_slot
    localparam int PORT = e / SLOTS;

    logic                 arrive;
    logic [NUM_PORTS-1:0] link_here;

    assign arrive = arrival_valid[PORT] && (arrival_entry[PORT] == ENTRY_W'(e));
    assign slot_aged[e] = (age_left_q[e] == '0);

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_link
      assign link_here[p] = link_valid[p] && (link_from[p] == ENTRY_W'(e));
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        next_q[e] <= '0;
      end else if (|link_here) begin
        next_q[e] <= link_here[0] ? arrival_entry[0] : arrival_entry[NUM_PORTS-1];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_q[e] <= 1'b0;
      end else if (arrive) begin
        write_q[e] <= ingress_arb_new_i[PORT].is_write;
      end
    end

    // An idle slot's counter may run down, the next arrival loads it again
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        age_left_q[e] <= '0;
      end else if (arrive) begin
        age_left_q[e] <= regs_arb_cfg_i.age_limit;
      end else if (!slot_aged[e]) begin
        age_left_q[e] <= age_left_q[e] - AGE_W'(1);
      end
    end
  end

  // Group lists, the grant unlinks before the arrivals append
  for (genvar g = 0; g < GROUPS; g++) begin : g_list
    logic [NUM_PORTS-1:0] arrive;
    logic                 any_arrival;
    logic [  ENTRY_W-1:0] first_arrival;
    logic [  ENTRY_W-1:0] last_arrival;
    logic [  ENTRY_W-1:0] second_after;
    logic [  ENTRY_W-1:0] second_next;
    logic                 second_load;

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      assign arrive[p] = arrival_to_group[p][g];
    end

    assign any_arrival = |arrive;

    always_comb begin
      first_arrival = '0;
      last_arrival  = '0;
      for (int p = NUM_PORTS - 1; p >= 0; p--) begin
        if (arrive[p]) begin
          first_arrival = arrival_entry[p];
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (arrive[p]) begin
          last_arrival = arrival_entry[p];
        end
      end
    end

    // The second after the unlink, then after the arrivals
    assign second_after = grant_hit[g] ? next_q[second_q[g]] : second_q[g];

    always_comb begin
      second_load = grant_hit[g] || any_arrival;
      second_next = second_after;
      if (count_after[g] == COUNT_W'(1)) begin
        second_load = any_arrival;
        second_next = first_arrival;
      end else if (count_after[g] == '0) begin
        second_load = (NUM_PORTS > 1) && (&arrive);
        second_next = last_arrival;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q[g] <= '0;
      end else if (grant_hit[g] || any_arrival) begin
        head_q[g] <= (!left_after[g] && any_arrival) ? first_arrival : head_after[g];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        second_q[g] <= '0;
      end else if (second_load) begin
        second_q[g] <= second_next;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tail_q[g] <= '0;
      end else if (any_arrival) begin
        tail_q[g] <= last_arrival;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[g] <= '0;
      end else if (grant_hit[g] || any_arrival) begin
        count_q[g] <= count_after[g] + COUNT_W'($countones(arrive));
      end
    end
  end

  // Returns are registered before they count, which only holds an entry one
  // cycle longer
  mch_release_t [SUBCH_PER_CHANNEL-1:0] release_q;
  logic                                 completion_release_q;
  logic         [SUBCH_PER_CHANNEL-1:0] write_block_q;
  logic         [SUBCH_PER_CHANNEL-1:0] block_q;

  // A write that meets a failed subchannel in its insert cycle leaves its
  // write entry in the next cycle without a release, so its entry and host
  // cap are returned from the insert, registered like a release
  logic                                 failed_write_valid_q;
  logic                                 failed_write_subch_q;
  logic         [           HOST_W-1:0] failed_write_host_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q            <= '0;
      completion_release_q <= 1'b0;
      write_block_q        <= '0;
      block_q              <= '0;
    end else begin
      release_q            <= sub_arb_release_i;
      completion_release_q <= rsp_arb_cpl_release_i;
      write_block_q        <= sub_arb_wr_block_i;
      block_q              <= sub_arb_block_i;
    end
  end

  // Free queue entries
  logic [QUEUES-1:0][FREE_W-1:0] queue_free_q;

  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    localparam int SUBCH = q / 2;
    localparam int KIND = q % 2;

    logic       taken;
    logic [1:0] returned;

    assign taken = grant_valid_q && (grant_group_q[0] == 1'(SUBCH)) && (grant_write_q == 1'(KIND));
    assign returned = (KIND == 0) ? 2'(release_q[SUBCH].rd_valid)
        : 2'(release_q[SUBCH].wr_valid)
          + 2'(failed_write_valid_q && (failed_write_subch_q == 1'(SUBCH)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_free_q[q] <= (KIND == 0) ? READ_ENTRIES : WRITE_ENTRIES;
      end else if (taken || (returned != '0)) begin
        queue_free_q[q] <= queue_free_q[q] + FREE_W'(returned) - FREE_W'(taken);
      end
    end
  end

  // Entries held per host, subchannel and kind
  logic [NUM_HOSTS-1:0][SUBCH_PER_CHANNEL-1:0][KINDS-1:0][CREDIT_W-1:0] held_q;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_held
    for (genvar s = 0; s < SUBCH_PER_CHANNEL; s++) begin : g_subch
      for (genvar k = 0; k < KINDS; k++) begin : g_kind
        logic       taken;
        logic [1:0] returned;

        assign taken = grant_hit[2*h+s] && (grant_write_q == 1'(k));
        assign returned = (k == 0) ?
            2'(release_q[s].rd_valid && (release_q[s].rd_host == HOST_W'(h))) :
            2'(release_q[s].wr_valid && (release_q[s].wr_host == HOST_W'(h)))
            + 2'(failed_write_valid_q && (failed_write_subch_q == 1'(s))
                 && (failed_write_host_q == HOST_W'(h)));

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            held_q[h][s][k] <= '0;
          end else if (taken || (returned != '0)) begin
            held_q[h][s][k] <= held_q[h][s][k] + CREDIT_W'(taken) - CREDIT_W'(returned);
          end
        end
      end
    end
  end

  // Completion places of the port
  logic [POOL_W-1:0] pool_free_q;
  logic              pool_taken;

  assign pool_taken = grant_valid_q && grant_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_free_q <= POOL_W'(NODATA_POOL);
    end else if (pool_taken != completion_release_q) begin
      pool_free_q <= pool_taken ? pool_free_q - POOL_W'(1) : pool_free_q + POOL_W'(1);
    end
  end

  // Stage 1
  logic [     GROUPS-1:0]                  group_valid_q;
  logic [     GROUPS-1:0][    ENTRY_W-1:0] group_entry_q;
  logic [     GROUPS-1:0]                  group_write_q;
  logic [     GROUPS-1:0]                  group_aged_q;
  logic [     GROUPS-1:0]                  group_cap_ok_q;
  logic [     GROUPS-1:0]                  group_cap_two_q;
  logic [     QUEUES-1:0][ROOM_LEVELS-1:0] queue_room_q;
  logic [ROOM_LEVELS-1:0]                  pool_room_q;
  logic [     QUEUES-1:0][ROOM_LEVELS-2:0] queue_room_after;
  logic [ROOM_LEVELS-2:0]                  pool_room_after;
  logic [     GROUPS-1:0]                  group_empty;

  for (genvar g = 0; g < GROUPS; g++) begin : g_stage1
    localparam int HOST = g / 2;
    localparam int SUBCH = g % 2;

    logic [ENTRY_W-1:0] head;
    logic               write;
    logic               aged;
    logic [  KINDS-1:0] cap_one;
    logic [  KINDS-1:0] cap_two;
    logic               cap_used;

    // Both candidates are read from registers, the grant only chooses
    assign head = head_after[g];
    assign write = grant_hit[g] ? write_q[second_q[g]] : write_q[head_q[g]];
    assign aged = grant_hit[g] ? slot_aged[second_q[g]] : slot_aged[head_q[g]];
    assign group_empty[g] = (count_q[g] == '0);

    // The grant in grant_q is still in flight when stage 2 reads these flags,
    // and it is the only one that can use this group's cap there
    assign cap_used = grant_hit[g] && (grant_write_q == write);

    // The register file stores a cap of at least 2
    for (genvar k = 0; k < KINDS; k++) begin : g_kind
      logic [CREDIT_W:0] cap;
      logic [CREDIT_W:0] held;

      assign cap = (k == 0) ? {1'b0, regs_arb_cfg_i.cap_rd[HOST]} : {1'b0, regs_arb_cfg_i.cap_wr[HOST]};
      assign held = {1'b0, held_q[HOST][SUBCH][k]};
      assign cap_one[k] = (held < cap);
      assign cap_two[k] = (held + (CREDIT_W + 1)'(1) < cap);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_valid_q[g]   <= 1'b0;
        group_entry_q[g]   <= '0;
        group_write_q[g]   <= 1'b0;
        group_aged_q[g]    <= 1'b0;
        group_cap_ok_q[g]  <= 1'b0;
        group_cap_two_q[g] <= 1'b0;
      end else begin
        group_valid_q[g]   <= left_after[g];
        group_entry_q[g]   <= head;
        group_write_q[g]   <= write;
        group_aged_q[g]    <= aged;
        group_cap_ok_q[g]  <= cap_used ? cap_two[write] : cap_one[write];
        group_cap_two_q[g] <= cap_two[write];
      end
    end
  end

  for (genvar q = 0; q < QUEUES; q++) begin : g_queue_room
    for (genvar level = 0; level < ROOM_LEVELS; level++) begin : g_level
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          queue_room_q[q][level] <= 1'b0;
        end else begin
          queue_room_q[q][level] <= (queue_free_q[q] > FREE_W'(level));
        end
      end
    end
  end

  for (genvar level = 0; level < ROOM_LEVELS; level++) begin : g_pool_room
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pool_room_q[level] <= 1'b0;
      end else begin
        pool_room_q[level] <= (pool_free_q > POOL_W'(level));
      end
    end
  end

  // The same flags less the grant in grant_q, which is the older of the two
  // in flight when stage 2 reads them. Stage 2 takes off only the newer one,
  // and registers these flags itself once it knows the newer one.
  for (genvar q = 0; q < QUEUES; q++) begin : g_queue_room_after
    localparam int SUBCH = q / 2;
    localparam int KIND = q % 2;

    logic older;

    assign older = grant_valid_q && (grant_group_q[0] == 1'(SUBCH)) && (grant_write_q == 1'(KIND));

    for (genvar level = 0; level < ROOM_LEVELS - 1; level++) begin : g_level
      assign queue_room_after[q][level] = (queue_free_q[q] > FREE_W'(level + int'(older)));
    end
  end

  for (genvar level = 0; level < ROOM_LEVELS - 1; level++) begin : g_pool_room_after
    assign pool_room_after[level] = (pool_free_q > POOL_W'(level + int'(pool_taken)));
  end

  // Stage 2
  mch_arb_select #(
      .NUM_HOSTS(NUM_HOSTS),
      .ENTRY_W  (ENTRY_W)
  ) u_select (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_quantum_i   (regs_arb_cfg_i.quantum[NUM_HOSTS-1:0]),
      .group_valid_i    (group_valid_q),
      .group_entry_i    (group_entry_q),
      .group_write_i    (group_write_q),
      .group_aged_i     (group_aged_q),
      .group_cap_ok_i   (group_cap_ok_q),
      .queue_room_next_i(queue_room_after),
      .pool_room_next_i (pool_room_after),
      .write_block_i    (write_block_q),
      .block_i          (block_q),
      .group_empty_i    (group_empty),
      .pick_valid_o     (pick_valid),
      .pick_entry_o     (pick_entry),
      .grant_valid_o    (grant_valid_q),
      .grant_group_o    (grant_group_q),
      .grant_entry_o    (grant_entry_q),
      .grant_write_o    (grant_write_q)
  );

  // Grant to the ingress, the slot index goes straight from the register.
  // Each port has registers of its own, loaded every cycle from the heads of
  // its own slots, because one copy driving both ingresses missed timing on
  // its fanout and an enable from the picked slot's port was late.
  logic [NUM_PORTS-1:0]                   port_grant_q;
  logic [NUM_PORTS-1:0][SLOT_INDEX_W-1:0] port_slot_q;
  logic [   PORT_W-1:0]                   grant_port;

  if (NUM_PORTS > 1) begin : g_grant_port
    assign grant_port = grant_entry_q[ENTRY_W-1:SLOT_INDEX_W];
  end else begin : g_one_port
    assign grant_port = '0;
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_grant
    logic in_port;

    // The entry is zero without a pick, so the slot needs no valid
    assign in_port = ((int'(pick_entry) >> SLOT_INDEX_W) == p);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_grant_q[p] <= 1'b0;
        port_slot_q[p]  <= '0;
      end else begin
        port_grant_q[p] <= pick_valid && in_port;
        port_slot_q[p]  <= in_port ? pick_entry[SLOT_INDEX_W-1:0] : '0;
      end
    end

    assign arb_ingress_grant_o[p].valid = port_grant_q[p];
    assign arb_ingress_grant_o[p].slot  = SLOT_W'(port_slot_q[p]);
  end

  // Header read, one cycle after the grant reaches the ingress
  logic                          read_valid_q;
  logic             [PORT_W-1:0] read_port_q;
  logic                          read_write_q;
  mch_ingress_hdr_t              read_hdr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else if (grant_valid_q || read_valid_q) begin
      read_valid_q <= grant_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_port_q  <= '0;
      read_write_q <= 1'b0;
    end else if (grant_valid_q) begin
      read_port_q  <= grant_port;
      read_write_q <= grant_write_q;
    end
  end

  // Port inputs padded to every value of read_port_q, so that no read passes
  // the end of an array at one port
  localparam int PORT_SLOTS = 1 << PORT_W;

  mch_ingress_hdr_t [PORT_SLOTS-1:0]             port_hdr;
  logic             [PORT_SLOTS-1:0][LINE_W-1:0] port_data;
  logic             [PORT_SLOTS-1:0][MASK_W-1:0] port_mask;

  always_comb begin
    port_hdr  = '0;
    port_data = '0;
    port_mask = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_hdr[p]  = ingress_arb_hdr_i[p];
      port_data[p] = ingress_arb_data_i[p];
      port_mask[p] = ingress_arb_mask_i[p];
    end
  end

  assign read_hdr = port_hdr[read_port_q];

  // Insert, three cycles after the pick
  logic                        insert_valid_q;
  logic                        insert_subch_q;
  logic                        insert_write_q;
  logic                        insert_partial_q;
  logic                        insert_poison_q;
  logic           [HOST_W-1:0] insert_host_q;
  logic           [ TAG_W-1:0] insert_tag_q;
  mch_dram_addr_t              insert_dram_q;
  logic           [LINE_W-1:0] insert_data_q;
  logic           [MASK_W-1:0] insert_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      insert_valid_q <= 1'b0;
    end else begin
      insert_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      insert_subch_q   <= 1'b0;
      insert_write_q   <= 1'b0;
      insert_partial_q <= 1'b0;
      insert_poison_q  <= 1'b0;
      insert_host_q    <= '0;
      insert_tag_q     <= '0;
      insert_dram_q    <= '0;
    end else if (read_valid_q) begin
      insert_subch_q   <= read_hdr.subch;
      insert_write_q   <= read_write_q;
      insert_partial_q <= read_write_q && (read_hdr.opcode == OP_WRITE_PARTIAL);
      insert_poison_q  <= read_hdr.poison;
      insert_host_q    <= read_hdr.host;
      insert_tag_q     <= read_hdr.tag;
      insert_dram_q    <= read_hdr.dram;
    end
  end

  // Line and mask are only loaded for writes
  always_ff @(posedge clk) begin
    if (read_valid_q && read_write_q) begin
      insert_data_q <= port_data[read_port_q];
      insert_mask_q <= port_mask[read_port_q];
    end
  end

  for (genvar s = 0; s < SUBCH_PER_CHANNEL; s++) begin : g_insert
    assign arb_sub_insert_o[s].valid    = insert_valid_q && (insert_subch_q == 1'(s));
    assign arb_sub_insert_o[s].is_write = insert_write_q;
    assign arb_sub_insert_o[s].partial  = insert_partial_q;
    assign arb_sub_insert_o[s].poison   = insert_poison_q;
    assign arb_sub_insert_o[s].host     = insert_host_q;
    assign arb_sub_insert_o[s].tag      = insert_tag_q;
    assign arb_sub_insert_o[s].dram     = insert_dram_q;
  end

  assign arb_sub_wdata_o = insert_data_q;
  assign arb_sub_wmask_o = insert_mask_q;

  // Return of a write inserted into a failed subchannel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_write_valid_q <= 1'b0;
    end else if (failed_write_valid_q || insert_valid_q) begin
      failed_write_valid_q <= insert_valid_q && insert_write_q && sub_arb_failed_i[insert_subch_q];
    end
  end

  always_ff @(posedge clk) begin
    if (insert_valid_q) begin
      failed_write_subch_q <= insert_subch_q;
      failed_write_host_q  <= insert_host_q;
    end
  end

  // Completion of a write, a cycle after its insert, its place was reserved at
  // the grant. The status is taken in the insert cycle, in which the queue
  // drops a write that meets a failed subchannel, and registered, so that the
  // failed input never reaches the completion output.
  logic     cpl_valid_q;
  mch_rsp_t cpl_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_valid_q <= 1'b0;
    end else if (cpl_valid_q || insert_valid_q) begin
      cpl_valid_q <= insert_valid_q && insert_write_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_q <= '0;
    end else if (insert_valid_q && insert_write_q) begin
      cpl_q.host   <= insert_host_q;
      cpl_q.tag    <= insert_tag_q;
      cpl_q.status <= sub_arb_failed_i[insert_subch_q] ? RSP_ERROR : RSP_OK;
    end
  end

  assign arb_rsp_cpl_valid_o = cpl_valid_q;
  assign arb_rsp_cpl_o       = cpl_q;

endmodule
