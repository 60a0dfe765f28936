// Checker for mch_top: the read bound of a failed subchannel at the ports
module mch_top_chk
  import mch_pkg::*;
#(
    parameter  int NUM_CHANNELS = 2,
    parameter  int QUEUE_DEPTH  = 32,
    localparam int NUM_PORTS    = NUM_CHANNELS,
    localparam int NUM_SUBCH    = NUM_CHANNELS * SUBCH_PER_CHANNEL
) (
    input logic                        clk,
    input logic                        rst_n,
    input mch_insert_t [NUM_SUBCH-1:0] arb_sub_insert,
    input logic        [NUM_SUBCH-1:0] sub_regs_failed,
    input logic        [NUM_PORTS-1:0] mc_host_rsp_data_valid_o,
    input mch_rsp_t    [NUM_PORTS-1:0] mc_host_rsp_data_o,
    input logic        [NUM_PORTS-1:0] host_mc_rsp_data_ready_i
);

  // Bound of the Interface Specification, in counted cycles, and the reads
  // of one subchannel that can be outstanding: its queue, the POISON answer
  // handed over after its entry was released, the return slots, the read
  // return FIFO with its picked line and the port's output queue
  localparam int FAILED_READ_BOUND = QUEUE_DEPTH + 39;
  localparam int OUTSTANDING_LIMIT = QUEUE_DEPTH + 1 + RET_SLOTS + 3 + 2;
  localparam int TRACKED = OUTSTANDING_LIMIT + 1;

  // Tracked reads, per subchannel, from the insert to the response at the port
  logic                     entry_valid_q[NUM_SUBCH][TRACKED];
  logic        [HOST_W-1:0] entry_host_q [NUM_SUBCH][TRACKED];
  logic        [ TAG_W-1:0] entry_tag_q  [NUM_SUBCH][TRACKED];
  int unsigned              entry_count_q[NUM_SUBCH][TRACKED];

  // The grant comes ARB_INSERT_LAT cycles before the insert, and the count
  // starts in the cycle after the grant, so the cycles up to the insert are
  // kept here
  localparam int LEAD = ARB_INSERT_LAT - 1;

  logic [NUM_PORTS-1:0] transfer;
  logic [NUM_SUBCH-1:0] transfer_of;
  logic [NUM_SUBCH-1:0] counted;
  logic [NUM_SUBCH-1:0][LEAD-1:0] counted_history_q;
  logic [NUM_SUBCH-1:0] read_insert;
  logic [NUM_SUBCH-1:0] table_full;
  logic [NUM_SUBCH-1:0] over_bound;
  int unsigned outstanding[NUM_SUBCH];
  int unsigned match_count[NUM_PORTS];
  int free_entry[NUM_SUBCH];
  int match_entry[NUM_SUBCH];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign transfer[port] = mc_host_rsp_data_valid_o[port] && host_mc_rsp_data_ready_i[port];
  end

  // Which subchannel each response at the port belongs to
  always_comb begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      int port;
      port = s / SUBCH_PER_CHANNEL;
      match_entry[s] = -1;
      for (int e = 0; e < TRACKED; e++) begin
        if (transfer[port] && entry_valid_q[s][e]
            && (entry_host_q[s][e] == mc_host_rsp_data_o[port].host)
            && (entry_tag_q[s][e] == mc_host_rsp_data_o[port].tag)) begin
          match_entry[s] = e;
        end
      end
      transfer_of[s] = (match_entry[s] >= 0);
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      match_count[port] = 0;
      for (int sub = 0; sub < SUBCH_PER_CHANNEL; sub++) begin
        match_count[port] += int'(transfer_of[SUBCH_PER_CHANNEL*port+sub]);
      end
    end
  end

  // A ready cycle counts for a subchannel unless it hands over a response of
  // the other subchannel of the port
  always_comb begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      int port;
      int other;
      port = s / SUBCH_PER_CHANNEL;
      other = s ^ 1;
      counted[s] = sub_regs_failed[s] && host_mc_rsp_data_ready_i[port] && !transfer_of[other];
      read_insert[s] = arb_sub_insert[s].valid && !arb_sub_insert[s].is_write;
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      free_entry[s]  = -1;
      outstanding[s] = 0;
      over_bound[s]  = 1'b0;
      for (int e = TRACKED - 1; e >= 0; e--) begin
        if (!entry_valid_q[s][e]) begin
          free_entry[s] = e;
        end
        outstanding[s] += int'(entry_valid_q[s][e]);
        if (entry_valid_q[s][e] && counted[s] && (entry_count_q[s][e] >= FAILED_READ_BOUND)) begin
          over_bound[s] = 1'b1;
        end
      end
      table_full[s] = (free_entry[s] < 0);
    end
  end

  // Bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted_history_q <= '0;
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int e = 0; e < TRACKED; e++) begin
          entry_valid_q[s][e] <= 1'b0;
          entry_count_q[s][e] <= 0;
        end
      end
    end else begin
      for (int s = 0; s < NUM_SUBCH; s++) begin
        int unsigned lead_count;
        lead_count = int'(counted[s]);
        for (int k = 0; k < LEAD; k++) begin
          lead_count += int'(counted_history_q[s][k]);
        end
        counted_history_q[s] <= {counted_history_q[s][LEAD-2:0], counted[s]};
        for (int e = 0; e < TRACKED; e++) begin
          if (entry_valid_q[s][e] && counted[s]) begin
            entry_count_q[s][e] <= entry_count_q[s][e] + 1;
          end
        end
        if (transfer_of[s]) begin
          entry_valid_q[s][match_entry[s]] <= 1'b0;
        end
        if (read_insert[s] && !table_full[s]) begin
          entry_valid_q[s][free_entry[s]] <= 1'b1;
          entry_host_q[s][free_entry[s]]  <= arb_sub_insert[s].host;
          entry_tag_q[s][free_entry[s]]   <= arb_sub_insert[s].tag;
          entry_count_q[s][free_entry[s]] <= lead_count;
        end
      end
    end
  end

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_sub
    failed_read_within_bound_a :
    assert property (@(posedge clk) disable iff (!rst_n) !over_bound[s]);

    reads_outstanding_within_limit_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      outstanding[s] + int'(read_insert[s]) <= OUTSTANDING_LIMIT);
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_match
    response_of_one_tracked_read_a :
    assert property (@(posedge clk) disable iff (!rst_n) transfer[port] |-> match_count[port] == 1);
  end

endmodule

bind mch_top mch_top_chk #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .QUEUE_DEPTH (QUEUE_DEPTH)
) u_chk (.*);
