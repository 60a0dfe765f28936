// Cover points of the pool check, one per error kind
module mch_pool_check_cov
  import mch_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input mch_pool_cfg_t                    regs_pool_cfg_i,
    input logic                             ingress_pool_valid_i,
    input logic          [      HOST_W-1:0] ingress_pool_host_i,
    input logic                             ingress_pool_write_i,
    input logic          [POOL_EXTENTS-1:0] covering,
    input logic          [POOL_EXTENTS-1:0] covering_writable
);

  logic [POOL_EXTENTS-1:0] bound;

  for (genvar extent = 0; extent < POOL_EXTENTS; extent++) begin : g_extent
    assign bound[extent] = regs_pool_cfg_i[extent].valid
                           && (regs_pool_cfg_i[extent].host == ingress_pool_host_i);
  end

  c_error_unbound_host :
  cover property (@(posedge clk) disable iff (!rst_n) ingress_pool_valid_i && (bound == '0));

  c_error_outside_extents :
  cover property (@(posedge clk) disable iff (!rst_n)
      ingress_pool_valid_i && (bound != '0) && (covering == '0));

  c_error_write_read_only :
  cover property (@(posedge clk) disable iff (!rst_n)
      ingress_pool_valid_i && ingress_pool_write_i && (covering != '0)
      && (covering_writable == '0));

  c_pool_pass_overlapping :
  cover property (@(posedge clk) disable iff (!rst_n) ingress_pool_valid_i && !$onehot0(covering));

endmodule

bind mch_pool_check mch_pool_check_cov u_cov (.*);
