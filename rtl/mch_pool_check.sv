// Pool table check in two stages. Stage 1 compares the request with all 64
// extents at once and registers which of them covering it. Stage 2 reduces those
// vectors to pass or fail, so the result belongs to the request presented in
// the previous cycle.
module mch_pool_check
  import mch_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  mch_pool_cfg_t                 regs_pool_cfg_i,
    input  logic                          ingress_pool_valid_i,
    input  logic          [   HOST_W-1:0] ingress_pool_host_i,
    input  logic          [GRANULE_W-1:0] ingress_pool_granule_i,
    input  logic                          ingress_pool_write_i,
    output logic                          pool_ingress_pass_o
);

  // Per-extent compare
  logic [POOL_EXTENTS-1:0] covering;
  logic [POOL_EXTENTS-1:0] covering_writable;

  for (genvar extent = 0; extent < POOL_EXTENTS; extent++) begin : g_extent
    mch_extent_t entry;

    assign entry = regs_pool_cfg_i[extent];
    assign covering[extent] = entry.valid && (entry.host == ingress_pool_host_i)
                              && (ingress_pool_granule_i >= entry.base)
                              && (ingress_pool_granule_i <= entry.limit);
    assign covering_writable[extent] = covering[extent] && !entry.read_only;
  end

  logic [POOL_EXTENTS-1:0] covering_s2;
  logic [POOL_EXTENTS-1:0] covering_writable_s2;
  logic                    write_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      covering_s2          <= '0;
      covering_writable_s2 <= '0;
      write_s2             <= 1'b0;
    end else if (ingress_pool_valid_i) begin
      covering_s2          <= covering;
      covering_writable_s2 <= covering_writable;
      write_s2             <= ingress_pool_write_i;
    end
  end

  // Reduce and decide
  assign pool_ingress_pass_o = write_s2 ? |covering_writable_s2 : |covering_s2;

endmodule
