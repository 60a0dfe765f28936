// Checker for mch_regs_host
module mch_regs_host_chk
  import mch_pkg::*;
#(
    parameter  int NUM_HOSTS = 16,
    localparam int WORD_W    = APB_ADDR_W - 2
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic             [    WORD_W-1:0] apb_word_i,
    input logic                              apb_write_i,
    input logic             [APB_DATA_W-1:0] apb_wdata_i,
    input mch_pool_cfg_t                     regs_pool_o,
    input mch_ingress_cfg_t                  regs_ingress_o,
    input mch_arb_cfg_t                      regs_arb_o
);

  // Word offsets, from the register table
  localparam logic [WORD_W-1:0] ARB_AGE_LIMIT_WORD = WORD_W'('h028 >> 2);
  localparam int QUANTUM_BASE = 'h300 >> 2;
  localparam int CAP_BASE = 'h340 >> 2;
  localparam int CREDITS_BASE = 'h380 >> 2;
  localparam int POOL_BASE = 'h800 >> 2;

  // The write decode is registered in the setup phase. Each write of the
  // access phase must still land in the register at its address, and no
  // register may change without a write to it.
  logic age_limit_write;

  assign age_limit_write = apb_write_i && (apb_word_i == ARB_AGE_LIMIT_WORD);

  age_limit_written_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    age_limit_write |=> regs_arb_o.age_limit == $past(
      apb_wdata_i[AGE_W-1:0]
  ));

  age_limit_by_write_a :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      regs_arb_o.age_limit
  ) |-> $past(
      age_limit_write
  ));

  // The write strobes are module-level vectors, because Verilator's $past of
  // a net declared inside a generate block reads the net of another iteration.
  logic [   NUM_HOSTS-1:0] quantum_write;
  logic [   NUM_HOSTS-1:0] cap_write;
  logic [   NUM_HOSTS-1:0] credits_write;
  logic [POOL_EXTENTS-1:0] extent_write;
  mch_extent_t             written;

  assign written = '{
          valid: apb_wdata_i[31],
          read_only: apb_wdata_i[30],
          host: apb_wdata_i[24+:HOST_W],
          limit: apb_wdata_i[12+:GRANULE_W],
          base: apb_wdata_i[0+:GRANULE_W]
      };

  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_host
    assign quantum_write[host] = apb_write_i && (apb_word_i == WORD_W'(QUANTUM_BASE + host));
    assign cap_write[host] = apb_write_i && (apb_word_i == WORD_W'(CAP_BASE + host));
    assign credits_write[host] = apb_write_i && (apb_word_i == WORD_W'(CREDITS_BASE + host));

    quantum_written_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      quantum_write[host] |=> regs_arb_o.quantum[host] == $past(
        apb_wdata_i[7:0]
    ));

    quantum_by_write_a :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        regs_arb_o.quantum[host]
    ) |-> $past(
        quantum_write[host]
    ));

    cap_by_write_a :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        {regs_arb_o.cap_rd[host], regs_arb_o.cap_wr[host]}
    ) |-> $past(
        cap_write[host]
    ));

    credits_written_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      credits_write[host] |=> regs_ingress_o.credits[host] == $past(
        apb_wdata_i[CREDIT_W-1:0]
    ));

    credits_by_write_a :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        regs_ingress_o.credits[host]
    ) |-> $past(
        credits_write[host]
    ));
  end

  for (genvar extent = 0; extent < POOL_EXTENTS; extent++) begin : g_pool
    assign extent_write[extent] = apb_write_i && (apb_word_i == WORD_W'(POOL_BASE + extent));

    extent_written_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      extent_write[extent] |=> regs_pool_o[extent] == $past(
        written
    ));

    extent_by_write_a :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        regs_pool_o[extent]
    ) |-> $past(
        extent_write[extent]
    ));
  end

endmodule

bind mch_regs_host mch_regs_host_chk #(.NUM_HOSTS(NUM_HOSTS)) u_chk (.*);
