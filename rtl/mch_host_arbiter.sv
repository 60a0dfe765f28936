// Host arbiter of one channel. It keeps a descriptor for every ingress slot of
// every port whose request targets this channel, and an age matrix over them.
// Each cycle it registers, per entry, whether it heads its host and
// subchannel order and whether its queue, host cap and completion pool have
// room, and the select stage grants one entry from those flags. The grant is
// registered on its way to the ingress, its header and line come back one
// cycle after that, and the request is inserted into the subchannel three
// cycles after the grant.
module mch_host_arbiter
  import mch_pkg::*;
#(
    parameter int NUM_HOSTS   = 16,
    parameter int NUM_PORTS   = 2,
    parameter int QUEUE_DEPTH = 32,
    parameter int CHANNEL     = 0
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
    input  logic         [SUBCH_PER_CHANNEL-1:0] sub_arb_failed_i,

    // Write completions
    output logic     arb_rsp_cpl_valid_o,
    output mch_rsp_t arb_rsp_cpl_o,
    input  logic     rsp_arb_cpl_release_i
);

  localparam int NUM_ENTRIES = NUM_PORTS * INGRESS_SLOTS;
  localparam int HOST_INDEX_W = (NUM_HOSTS > 1) ? $clog2(NUM_HOSTS) : 1;
  localparam int PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int PAIRS = NUM_ENTRIES * (NUM_ENTRIES - 1) / 2;
  localparam int FREE_W = QIDX_W + 1;
  localparam int POOL_W = $clog2(NODATA_POOL + 1);
  localparam int KINDS = 2;  // index 0 read, 1 write
  localparam logic [FREE_W-1:0] READ_ENTRIES = FREE_W'(QUEUE_DEPTH);
  localparam logic [FREE_W-1:0] WRITE_ENTRIES = FREE_W'(QUEUE_DEPTH - 1);

  // New requests of this channel
  logic [  NUM_PORTS-1:0]                   port_keep;
  logic [  NUM_PORTS-1:0][HOST_INDEX_W-1:0] port_host;
  logic [NUM_ENTRIES-1:0]                   entry_insert;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_new
    assign port_keep[p] = ingress_arb_new_i[p].valid && (ingress_arb_new_i[p].channel == 1'(CHANNEL));
    assign port_host[p] = ingress_arb_new_i[p].host[HOST_INDEX_W-1:0];

    for (genvar slot = 0; slot < INGRESS_SLOTS; slot++) begin : g_slot
      assign entry_insert[p*INGRESS_SLOTS+slot] = port_keep[p]
                                                  && (ingress_arb_new_i[p].slot == SLOT_W'(slot));
    end
  end

  // Entry descriptors
  logic [NUM_ENTRIES-1:0]                   grant;
  logic [NUM_ENTRIES-1:0]                   entry_valid_q;
  logic [NUM_ENTRIES-1:0][HOST_INDEX_W-1:0] entry_host_q;
  logic [NUM_ENTRIES-1:0]                   entry_subch_q;
  logic [NUM_ENTRIES-1:0]                   entry_write_q;
  logic [NUM_ENTRIES-1:0][       AGE_W-1:0] entry_age_left_q;

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_entry
    localparam int P = e / INGRESS_SLOTS;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_valid_q[e] <= 1'b0;
      end else if (entry_insert[e] || grant[e]) begin
        entry_valid_q[e] <= entry_insert[e];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_host_q[e]  <= '0;
        entry_subch_q[e] <= 1'b0;
        entry_write_q[e] <= 1'b0;
      end else if (entry_insert[e]) begin
        entry_host_q[e]  <= port_host[P];
        entry_subch_q[e] <= ingress_arb_new_i[P].subch;
        entry_write_q[e] <= ingress_arb_new_i[P].is_write;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_age_left_q[e] <= '0;
      end else if (entry_insert[e]) begin
        entry_age_left_q[e] <= regs_arb_cfg_i.age_limit;
      end else if (entry_valid_q[e] && (entry_age_left_q[e] != '0)) begin
        entry_age_left_q[e] <= entry_age_left_q[e] - AGE_W'(1);
      end
    end
  end

  // Arrival order, same-cycle arrivals ordered by port
  logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] entry_older;

  mch_age_matrix #(
      .N(NUM_ENTRIES)
  ) u_age_matrix (
      .clk     (clk),
      .rst_n   (rst_n),
      .insert_i(entry_insert),
      .remove_i(grant),
      .older_o (entry_older)
  );

  // Host match of entry pairs, one stored bit per pair, written when either
  // entry of the pair is inserted
  logic [NUM_ENTRIES-1:0][HOST_INDEX_W-1:0] host_source;
  logic [  NUM_PORTS-1:0][ NUM_ENTRIES-1:0] port_host_match;
  logic [      PAIRS-1:0]                   pair_same_host_q;
  logic [NUM_ENTRIES-1:0][ NUM_ENTRIES-1:0] entry_same_host;

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_host_source
    assign host_source[e] = entry_insert[e] ? port_host[e/INGRESS_SLOTS] : entry_host_q[e];
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_match
    for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_entry
      assign port_host_match[p][e] = (port_host[p] == host_source[e]);
    end
  end

  for (genvar i = 1; i < NUM_ENTRIES; i++) begin : g_pair_row
    for (genvar j = 0; j < i; j++) begin : g_pair_column
      localparam int PAIR = i * (i - 1) / 2 + j;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pair_same_host_q[PAIR] <= 1'b0;
        end else if (entry_insert[i] || entry_insert[j]) begin
          pair_same_host_q[PAIR] <= entry_insert[i] ? port_host_match[i/INGRESS_SLOTS][j]
                                                    : port_host_match[j/INGRESS_SLOTS][i];
        end
      end
    end
  end

  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_same_host_row
    for (genvar j = 0; j < NUM_ENTRIES; j++) begin : g_same_host_column
      if (j < i) begin : g_lower
        assign entry_same_host[i][j] = pair_same_host_q[i*(i-1)/2+j];
      end else if (j > i) begin : g_upper
        assign entry_same_host[i][j] = pair_same_host_q[j*(j-1)/2+i];
      end else begin : g_diagonal
        assign entry_same_host[i][j] = 1'b1;
      end
    end
  end

  // Grant attributes and registered returns
  logic                                                           grant_valid;
  logic         [SUBCH_PER_CHANNEL-1:0][KINDS-1:0][NUM_HOSTS-1:0] grant_queue_host;
  logic                                                           grant_write;
  mch_release_t [SUBCH_PER_CHANNEL-1:0]                           release_q;
  logic                                                           completion_release_q;
  logic         [SUBCH_PER_CHANNEL-1:0]                           write_block_q;

  // Returns are registered before they count, which only delays a free entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q            <= '0;
      completion_release_q <= 1'b0;
      write_block_q        <= '0;
    end else begin
      release_q            <= sub_arb_release_i;
      completion_release_q <= rsp_arb_cpl_release_i;
      write_block_q        <= sub_arb_wr_block_i;
    end
  end

  // Free queue entries per subchannel and kind
  logic [SUBCH_PER_CHANNEL-1:0][KINDS-1:0][FREE_W-1:0] queue_free_q;

  for (genvar s = 0; s < SUBCH_PER_CHANNEL; s++) begin : g_queue
    for (genvar k = 0; k < KINDS; k++) begin : g_kind
      logic taken;
      logic returned;

      assign taken = |grant_queue_host[s][k];
      assign returned = (k == 0) ? release_q[s].rd_valid : release_q[s].wr_valid;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          queue_free_q[s][k] <= (k == 0) ? READ_ENTRIES : WRITE_ENTRIES;
        end else if (taken != returned) begin
          queue_free_q[s][k] <= taken ? queue_free_q[s][k] - FREE_W'(1)
                                      : queue_free_q[s][k] + FREE_W'(1);
        end
      end
    end
  end

  // Entries held per host, subchannel and kind
  logic [NUM_HOSTS-1:0][SUBCH_PER_CHANNEL-1:0][KINDS-1:0][CREDIT_W-1:0] host_held_q;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host_held
    for (genvar s = 0; s < SUBCH_PER_CHANNEL; s++) begin : g_subch
      for (genvar k = 0; k < KINDS; k++) begin : g_kind
        logic taken;
        logic returned;

        assign taken = grant_queue_host[s][k][h];
        assign returned = (k == 0) ?
            release_q[s].rd_valid && (release_q[s].rd_host == HOST_W'(h)) :
            release_q[s].wr_valid && (release_q[s].wr_host == HOST_W'(h));

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            host_held_q[h][s][k] <= '0;
          end else if (taken != returned) begin
            host_held_q[h][s][k] <= taken ? host_held_q[h][s][k] + CREDIT_W'(1)
                                          : host_held_q[h][s][k] - CREDIT_W'(1);
          end
        end
      end
    end
  end

  // Places in the no-data completion pool of the port
  logic [POOL_W-1:0] pool_free_q;
  logic              pool_taken;

  always_comb begin
    pool_taken = 1'b0;
    for (int s = 0; s < SUBCH_PER_CHANNEL; s++) begin
      pool_taken = pool_taken | (|grant_queue_host[s][1]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_free_q <= POOL_W'(NODATA_POOL);
    end else if (pool_taken != completion_release_q) begin
      pool_free_q <= pool_taken ? pool_free_q - POOL_W'(1) : pool_free_q + POOL_W'(1);
    end
  end

  // Room for one and for two more grants
  logic [SUBCH_PER_CHANNEL-1:0][            KINDS-1:0]            queue_one;
  logic [SUBCH_PER_CHANNEL-1:0][            KINDS-1:0]            queue_two;
  logic [        NUM_HOSTS-1:0][SUBCH_PER_CHANNEL-1:0][KINDS-1:0] cap_one;
  logic [        NUM_HOSTS-1:0][SUBCH_PER_CHANNEL-1:0][KINDS-1:0] cap_two;

  for (genvar s = 0; s < SUBCH_PER_CHANNEL; s++) begin : g_queue_room
    for (genvar k = 0; k < KINDS; k++) begin : g_kind
      assign queue_one[s][k] = (queue_free_q[s][k] != '0);
      assign queue_two[s][k] = (queue_free_q[s][k] > FREE_W'(1));
    end
  end

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_cap_room
    for (genvar s = 0; s < SUBCH_PER_CHANNEL; s++) begin : g_subch
      for (genvar k = 0; k < KINDS; k++) begin : g_kind
        logic [CREDIT_W:0] cap;
        logic [CREDIT_W:0] held;

        assign cap = (k == 0) ? {1'b0, regs_arb_cfg_i.cap_rd[h]} : {1'b0, regs_arb_cfg_i.cap_wr[h]};
        assign held = {1'b0, host_held_q[h][s][k]};
        assign cap_one[h][s][k] = (held < cap);
        assign cap_two[h][s][k] = (held + (CREDIT_W + 1)'(1) < cap);
      end
    end
  end

  // Per-entry flags, registered for the select stage
  logic [NUM_ENTRIES-1:0]                  entry_first_q;
  logic [NUM_ENTRIES-1:0]                  entry_second_q;
  logic [NUM_ENTRIES-1:0]                  entry_queue_one_q;
  logic [NUM_ENTRIES-1:0]                  entry_queue_two_q;
  logic [NUM_ENTRIES-1:0]                  entry_cap_one_q;
  logic [NUM_ENTRIES-1:0]                  entry_cap_two_q;
  logic [NUM_ENTRIES-1:0]                  entry_aged_q;
  logic                                    pool_one_q;
  logic                                    pool_two_q;

  // An entry is second in its order when every older entry of its host and
  // subchannel is the first one, since each order has a single first entry
  logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] group_older;
  logic [NUM_ENTRIES-1:0]                  entry_first;
  logic [NUM_ENTRIES-1:0]                  entry_second;

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_order
    for (genvar j = 0; j < NUM_ENTRIES; j++) begin : g_group
      assign group_older[e][j] = entry_older[e][j] && entry_same_host[e][j]
                                 && (entry_subch_q[j] == entry_subch_q[e]);
    end

    assign entry_first[e] = entry_valid_q[e] && !(|group_older[e]);
    assign entry_second[e] = entry_valid_q[e] && (|group_older[e])
                             && !(|(group_older[e] & ~entry_first));
  end

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_flags
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_first_q[e]     <= 1'b0;
        entry_second_q[e]    <= 1'b0;
        entry_queue_one_q[e] <= 1'b0;
        entry_queue_two_q[e] <= 1'b0;
        entry_cap_one_q[e]   <= 1'b0;
        entry_cap_two_q[e]   <= 1'b0;
        entry_aged_q[e]      <= 1'b0;
      end else begin
        entry_first_q[e]     <= entry_first[e];
        entry_second_q[e]    <= entry_second[e];
        entry_queue_one_q[e] <= queue_one[entry_subch_q[e]][entry_write_q[e]];
        entry_queue_two_q[e] <= queue_two[entry_subch_q[e]][entry_write_q[e]];
        entry_cap_one_q[e]   <= cap_one[entry_host_q[e]][entry_subch_q[e]][entry_write_q[e]];
        entry_cap_two_q[e]   <= cap_two[entry_host_q[e]][entry_subch_q[e]][entry_write_q[e]];
        entry_aged_q[e]      <= entry_valid_q[e] && (entry_age_left_q[e] == '0);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_one_q <= 1'b0;
      pool_two_q <= 1'b0;
    end else begin
      pool_one_q <= (pool_free_q != '0);
      pool_two_q <= (pool_free_q > POOL_W'(1));
    end
  end

  // Select
  mch_arb_select #(
      .NUM_HOSTS  (NUM_HOSTS),
      .NUM_ENTRIES(NUM_ENTRIES)
  ) u_select (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_quantum_i    (regs_arb_cfg_i.quantum[NUM_HOSTS-1:0]),
      .entry_valid_i     (entry_valid_q),
      .entry_host_i      (entry_host_q),
      .entry_subch_i     (entry_subch_q),
      .entry_write_i     (entry_write_q),
      .entry_first_i     (entry_first_q),
      .entry_second_i    (entry_second_q),
      .entry_queue_one_i (entry_queue_one_q),
      .entry_queue_two_i (entry_queue_two_q),
      .entry_cap_one_i   (entry_cap_one_q),
      .entry_cap_two_i   (entry_cap_two_q),
      .entry_aged_i      (entry_aged_q),
      .pool_one_i        (pool_one_q),
      .pool_two_i        (pool_two_q),
      .write_block_i     (write_block_q),
      .entry_older_i     (entry_older),
      .entry_same_host_i (entry_same_host),
      .grant_o           (grant),
      .grant_valid_o     (grant_valid),
      .grant_queue_host_o(grant_queue_host),
      .grant_write_o     (grant_write)
  );

  // Grant to the ingress, registered because the select takes most of the
  // cycle. The slot is encoded after the register.
  logic [NUM_ENTRIES-1:0] sent_q;
  logic                   sent_valid_q;
  logic                   sent_write_q;
  logic [     PORT_W-1:0] sent_port;

  // Loaded every cycle, so the late grant drives no enable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q       <= '0;
      sent_valid_q <= 1'b0;
      sent_write_q <= 1'b0;
    end else begin
      sent_q       <= grant;
      sent_valid_q <= grant_valid;
      sent_write_q <= grant_write;
    end
  end

  always_comb begin
    sent_port = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      arb_ingress_grant_o[p].valid = |sent_q[p*INGRESS_SLOTS+:INGRESS_SLOTS];
      arb_ingress_grant_o[p].slot  = '0;
      for (int slot = 0; slot < INGRESS_SLOTS; slot++) begin
        if (sent_q[p*INGRESS_SLOTS+slot]) begin
          arb_ingress_grant_o[p].slot = arb_ingress_grant_o[p].slot | SLOT_W'(slot);
        end
      end
      if (arb_ingress_grant_o[p].valid) begin
        sent_port = sent_port | PORT_W'(p);
      end
    end
  end

  // Header read, one cycle after the grant reaches the ingress
  logic                          read_valid_q;
  logic             [PORT_W-1:0] read_port_q;
  logic                          read_write_q;
  mch_ingress_hdr_t              read_hdr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else if (sent_valid_q || read_valid_q) begin
      read_valid_q <= sent_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_port_q  <= '0;
      read_write_q <= 1'b0;
    end else if (sent_valid_q) begin
      read_port_q  <= sent_port;
      read_write_q <= sent_write_q;
    end
  end

  assign read_hdr = ingress_arb_hdr_i[read_port_q];

  // Insert, three cycles after the grant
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
      insert_data_q <= ingress_arb_data_i[read_port_q];
      insert_mask_q <= ingress_arb_mask_i[read_port_q];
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

  // Completion of a write at its insert, its place was reserved at the grant.
  // The queue drops a write that meets a failed subchannel in the same cycle.
  assign arb_rsp_cpl_valid_o  = insert_valid_q && insert_write_q;
  assign arb_rsp_cpl_o.host   = insert_host_q;
  assign arb_rsp_cpl_o.tag    = insert_tag_q;
  assign arb_rsp_cpl_o.status = sub_arb_failed_i[insert_subch_q] ? RSP_ERROR : RSP_OK;

endmodule
