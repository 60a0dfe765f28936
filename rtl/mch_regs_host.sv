// Host and pool registers of the register file: the arbiter's weights, caps
// and age limit, the ingress credits, the pending counts and the pool table.
// It decodes its own offsets from the APB word address, registers the write
// decode in the setup phase and takes writes in the access phase like the rest
// of the file. Its read data goes to mch_regs as one word for each block of 64
// words it has registers in, muxed by the low six address bits alone.
module mch_regs_host
  import mch_pkg::*;
#(
    parameter  int NUM_HOSTS    = 16,
    parameter  int NUM_CHANNELS = 2,
    localparam int NUM_PORTS    = NUM_CHANNELS,
    localparam int WORD_W       = APB_ADDR_W - 2
) (
    input logic clk,
    input logic rst_n,

    // Register access from mch_regs
    input  logic [    WORD_W-1:0] apb_word_i,
    input  logic                  apb_access_next_i,
    input  logic                  apb_write_i,
    input  logic [APB_DATA_W-1:0] apb_wdata_i,
    output logic [APB_DATA_W-1:0] host_scalar_value_o,
    output logic                  host_scalar_hit_o,
    output logic [APB_DATA_W-1:0] host_table_value_o,
    output logic                  host_table_hit_o,
    output logic [APB_DATA_W-1:0] host_pool_value_o,

    // Configuration
    output mch_pool_cfg_t    regs_pool_o,
    output mch_ingress_cfg_t regs_ingress_o,
    output mch_arb_cfg_t     regs_arb_o,

    // Status
    input logic [NUM_PORTS-1:0][MAX_HOSTS-1:0][CREDIT_W-1:0] ingress_regs_pending_i
);

  localparam int PENDING_W = CREDIT_W + 1;
  localparam int HOST_INDEX_W = $clog2(MAX_HOSTS);

  // Word offsets (byte offset / 4)
  localparam logic [WORD_W-1:0] ARB_AGE_LIMIT_WORD = WORD_W'('h028 >> 2);
  localparam int QUANTUM_BASE = 'h300 >> 2;
  localparam int CAP_BASE = 'h340 >> 2;
  localparam int CREDITS_BASE = 'h380 >> 2;
  localparam int PENDING_BASE = 'h3C0 >> 2;
  localparam int POOL_BASE = 'h800 >> 2;

  // Reset values
  localparam logic [AGE_W-1:0] ARB_AGE_LIMIT_RESET = 16'd1024;
  localparam logic [7:0] QUANTUM_RESET = 8'd4;
  localparam logic [CREDIT_W-1:0] CAP_RESET = 6'd8;
  localparam logic [CREDIT_W-1:0] CAP_MIN = 6'd2;
  localparam logic [CREDIT_W-1:0] CREDITS_RESET = CREDIT_W'(INGRESS_SLOTS / NUM_HOSTS);

  // Address decode
  logic                    hit_quantum;
  logic                    hit_cap;
  logic                    hit_credits;
  logic                    hit_pool;
  logic [HOST_INDEX_W-1:0] host_index;
  logic [EXTENT_IDX_W-1:0] extent_index;

  assign host_index = apb_word_i[HOST_INDEX_W-1:0];
  assign extent_index = apb_word_i[EXTENT_IDX_W-1:0];

  assign hit_quantum = ((apb_word_i >> 4) == WORD_W'(QUANTUM_BASE >> 4))
                       && (int'(apb_word_i[3:0]) < NUM_HOSTS);
  assign hit_cap = ((apb_word_i >> 4) == WORD_W'(CAP_BASE >> 4))
                   && (int'(apb_word_i[3:0]) < NUM_HOSTS);
  assign hit_credits = ((apb_word_i >> 4) == WORD_W'(CREDITS_BASE >> 4))
                       && (int'(apb_word_i[3:0]) < NUM_HOSTS);
  assign hit_pool = ((apb_word_i >> EXTENT_IDX_W) == WORD_W'(POOL_BASE >> EXTENT_IDX_W));

  // Write select
  // Decoded in the access phase, the enables of the 64 extents missed the
  // cycle behind the address's input delay. We decode every register in the
  // setup phase instead and keep one flop per register.
  logic                    age_limit_sel;
  logic [   NUM_HOSTS-1:0] quantum_sel;
  logic [   NUM_HOSTS-1:0] cap_sel;
  logic [   NUM_HOSTS-1:0] credits_sel;
  logic [POOL_EXTENTS-1:0] pool_sel;
  logic                    age_limit_sel_q;
  logic [   NUM_HOSTS-1:0] quantum_sel_q;
  logic [   NUM_HOSTS-1:0] cap_sel_q;
  logic [   NUM_HOSTS-1:0] credits_sel_q;
  logic [POOL_EXTENTS-1:0] pool_sel_q;

  assign age_limit_sel = (apb_word_i == ARB_AGE_LIMIT_WORD);

  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_host_sel
    assign quantum_sel[host] = hit_quantum && (int'(host_index) == host);
    assign cap_sel[host]     = hit_cap && (int'(host_index) == host);
    assign credits_sel[host] = hit_credits && (int'(host_index) == host);
  end

  for (genvar extent = 0; extent < POOL_EXTENTS; extent++) begin : g_pool_sel
    assign pool_sel[extent] = hit_pool && (int'(extent_index) == extent);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_limit_sel_q <= 1'b0;
      quantum_sel_q   <= '0;
      cap_sel_q       <= '0;
      credits_sel_q   <= '0;
      pool_sel_q      <= '0;
    end else if (apb_access_next_i) begin
      age_limit_sel_q <= age_limit_sel;
      quantum_sel_q   <= quantum_sel;
      cap_sel_q       <= cap_sel;
      credits_sel_q   <= credits_sel;
      pool_sel_q      <= pool_sel;
    end
  end

  // Register state
  logic        [   AGE_W-1:0] arb_age_limit_q;
  logic        [         7:0] quantum_q       [   NUM_HOSTS];
  logic        [CREDIT_W-1:0] cap_read_q      [   NUM_HOSTS];
  logic        [CREDIT_W-1:0] cap_write_q     [   NUM_HOSTS];
  logic        [CREDIT_W-1:0] credits_q       [   NUM_HOSTS];
  mch_extent_t                pool_q          [POOL_EXTENTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_age_limit_q <= ARB_AGE_LIMIT_RESET;
    end else if (apb_write_i && age_limit_sel_q) begin
      arb_age_limit_q <= apb_wdata_i[AGE_W-1:0];
    end
  end

  // Per-host registers
  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_host
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        quantum_q[host] <= QUANTUM_RESET;
      end else if (apb_write_i && quantum_sel_q[host]) begin
        quantum_q[host] <= apb_wdata_i[7:0];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cap_read_q[host]  <= CAP_RESET;
        cap_write_q[host] <= CAP_RESET;
      end else if (apb_write_i && cap_sel_q[host]) begin
        // A write of 0 or 1 stores 2, the smallest cap under which the age bound holds
        cap_read_q[host]  <= (apb_wdata_i[CREDIT_W-1:0] < CAP_MIN) ? CAP_MIN : apb_wdata_i[CREDIT_W-1:0];
        cap_write_q[host] <= (apb_wdata_i[8+:CREDIT_W] < CAP_MIN) ? CAP_MIN : apb_wdata_i[8+:CREDIT_W];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credits_q[host] <= CREDITS_RESET;
      end else if (apb_write_i && credits_sel_q[host]) begin
        credits_q[host] <= apb_wdata_i[CREDIT_W-1:0];
      end
    end
  end

  // Pool table, bits 29:28 of an extent are not stored
  logic unused_extent_bits;

  assign unused_extent_bits = ^apb_wdata_i[29:28];

  for (genvar extent = 0; extent < POOL_EXTENTS; extent++) begin : g_pool
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pool_q[extent] <= '0;
      end else if (apb_write_i && pool_sel_q[extent]) begin
        pool_q[extent] <= '{
            valid: apb_wdata_i[31],
            read_only: apb_wdata_i[30],
            host: apb_wdata_i[24+:HOST_W],
            limit: apb_wdata_i[12+:GRANULE_W],
            base: apb_wdata_i[0+:GRANULE_W]
        };
      end
    end
  end

  // Pending requests per host, summed over the ports
  logic [MAX_HOSTS-1:0][PENDING_W-1:0] host_pending;

  always_comb begin
    host_pending = '0;
    for (int host = 0; host < MAX_HOSTS; host++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        host_pending[host] = host_pending[host] + PENDING_W'(ingress_regs_pending_i[port][host]);
      end
    end
  end

  // Read views padded to the full host range, so that no read can index past
  // the end of an array
  logic [MAX_HOSTS-1:0][         7:0] quantum_read;
  logic [MAX_HOSTS-1:0][CREDIT_W-1:0] cap_read_read;
  logic [MAX_HOSTS-1:0][CREDIT_W-1:0] cap_write_read;
  logic [MAX_HOSTS-1:0][CREDIT_W-1:0] credits_read;

  always_comb begin
    quantum_read   = '0;
    cap_read_read  = '0;
    cap_write_read = '0;
    credits_read   = '0;
    for (int host = 0; host < NUM_HOSTS; host++) begin
      quantum_read[host]   = quantum_q[host];
      cap_read_read[host]  = cap_read_q[host];
      cap_write_read[host] = cap_write_q[host];
      credits_read[host]   = credits_q[host];
    end
  end

  // Read words
  // Decoded from the offset within the block only. mch_regs checks the
  // block number beside these and applies it after the setup phase register.
  localparam int OFFSET_W = 6;

  logic [OFFSET_W-1:0] read_offset;
  logic [         1:0] table_kind;

  assign read_offset = apb_word_i[OFFSET_W-1:0];
  assign table_kind  = read_offset[5:4];

  always_comb begin
    host_scalar_value_o = '0;
    host_scalar_hit_o   = (read_offset == ARB_AGE_LIMIT_WORD[OFFSET_W-1:0]);
    if (host_scalar_hit_o) begin
      host_scalar_value_o[AGE_W-1:0] = arb_age_limit_q;
    end
  end

  always_comb begin
    host_table_value_o = '0;
    host_table_hit_o   = (int'(read_offset[3:0]) < NUM_HOSTS);
    unique case (table_kind)
      2'(QUANTUM_BASE >> 4): host_table_value_o[7:0] = quantum_read[host_index];
      2'(CAP_BASE >> 4): begin
        host_table_value_o[CREDIT_W-1:0] = cap_read_read[host_index];
        host_table_value_o[8+:CREDIT_W]  = cap_write_read[host_index];
      end
      2'(CREDITS_BASE >> 4): host_table_value_o[CREDIT_W-1:0] = credits_read[host_index];
      2'(PENDING_BASE >> 4): host_table_value_o[PENDING_W-1:0] = host_pending[host_index];
    endcase
  end

  always_comb begin
    host_pool_value_o                = '0;
    host_pool_value_o[31]            = pool_q[extent_index].valid;
    host_pool_value_o[30]            = pool_q[extent_index].read_only;
    host_pool_value_o[24+:HOST_W]    = pool_q[extent_index].host;
    host_pool_value_o[12+:GRANULE_W] = pool_q[extent_index].limit;
    host_pool_value_o[0+:GRANULE_W]  = pool_q[extent_index].base;
  end

  // Configuration out
  always_comb begin
    for (int extent = 0; extent < POOL_EXTENTS; extent++) begin
      regs_pool_o[extent] = pool_q[extent];
    end
  end

  always_comb begin
    regs_ingress_o = '0;
    regs_arb_o     = '0;
    for (int host = 0; host < NUM_HOSTS; host++) begin
      regs_ingress_o.credits[host] = credits_q[host];
      regs_arb_o.quantum[host]     = quantum_q[host];
      regs_arb_o.cap_rd[host]      = cap_read_q[host];
      regs_arb_o.cap_wr[host]      = cap_write_q[host];
    end
    regs_arb_o.age_limit = arb_age_limit_q;
  end

endmodule
