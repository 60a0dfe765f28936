// Checker for mch_regs
module mch_regs_chk
  import mch_pkg::*;
#(
    parameter int NUM_HOSTS = 16,
    parameter int NUM_CHANNELS = 2,
    localparam int NUM_SUBCH = NUM_CHANNELS * SUBCH_PER_CHANNEL
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              apb_psel_i,
    input logic                              apb_penable_i,
    input logic                              apb_pwrite_i,
    input logic             [APB_ADDR_W-1:0] apb_paddr_i,
    input logic             [APB_DATA_W-1:0] apb_pwdata_i,
    input logic             [APB_DATA_W-1:0] apb_prdata_o,
    input logic                              apb_pready_o,
    input logic                              apb_pslverr_o,
    input logic                              regs_cpu_irq_o,
    input logic                              regs_map_write_o,
    input mch_timing_cfg_t                   regs_timing_o,
    input mch_map_cfg_t                      regs_map_o,
    input mch_refresh_cfg_t                  regs_refresh_o,
    input logic                              regs_init_start_o,
    input logic             [  INIT_IDX_W:0] regs_init_length_o,
    input mch_sub_status_t  [ NUM_SUBCH-1:0] sub_regs_status_i,
    input mch_failed_chip_t [ NUM_SUBCH-1:0] regs_failed_chip_o,
    input mch_failed_chip_t [ NUM_SUBCH-1:0] log_regs_mark_i,
    input logic                              log_regs_record_added_i,
    input mch_scrub_cfg_t                    regs_scrub_o,
    input logic             [ NUM_SUBCH-1:0] sub_regs_failed_i
);

  // Register map, written from the table of offsets
  function automatic logic mapped(logic [APB_ADDR_W-1:0] address);
    int offset;
    offset = int'({address[APB_ADDR_W-1:2], 2'b00});
    if (offset <= 'h030) return 1'b1;
    if (offset >= 'h040 && offset < 'h040 + 4 * NUM_SUBCH) return 1'b1;
    if (offset >= 'h060 && offset <= 'h07C) return 1'b1;
    if (offset == 'h0A0) return 1'b1;
    if (offset >= 'h080 && offset <= 'h088) return 1'b1;
    if (offset >= 'h090 && offset < 'h090 + 4 * NUM_SUBCH) return 1'b1;
    if (offset >= 'h0D0 && offset <= 'h0E4) return 1'b1;
    if (offset >= 'h0C0 && offset <= 'h0C8) return 1'b1;
    for (int sub = 0; sub < NUM_SUBCH; sub++) begin
      if (offset >= 'h400 + 'h40 * sub && offset < 'h400 + 'h40 * sub + 4 * NUM_CHIPS) return 1'b1;
    end
    if (offset >= 'h100 && offset <= 'h158) return 1'b1;
    if (offset >= 'h200 && offset <= 'h21C) return 1'b1;
    for (int group = 0; group < 4; group++) begin
      if (offset >= 'h300 + 'h40 * group && offset < 'h300 + 'h40 * group + 4 * NUM_HOSTS) begin
        return 1'b1;
      end
    end
    if (offset >= 'h800 && offset <= 'h8FC) return 1'b1;
    if (offset >= 'h1000 && offset <= 'h10FC) return 1'b1;
    return 1'b0;
  endfunction

  logic                  apb_setup;
  logic                  apb_access;
  logic                  apb_write_done;
  logic [APB_ADDR_W-1:0] offset;

  assign apb_setup      = apb_psel_i && !apb_penable_i;
  assign apb_access     = apb_psel_i && apb_penable_i;
  assign apb_write_done = apb_access && apb_pready_o && apb_pwrite_i;
  assign offset         = {apb_paddr_i[APB_ADDR_W-1:2], 2'b00};

  // APB protocol
  enable_needs_select_a :
  assert property (@(posedge clk) disable iff (!rst_n) apb_penable_i |-> apb_psel_i);

  setup_then_access_a :
  assert property (@(posedge clk) disable iff (!rst_n) apb_setup |=> apb_access);

  request_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n) apb_setup |=> $stable(
      apb_paddr_i
  ) && $stable(
      apb_pwrite_i
  ) && (!apb_pwrite_i || $stable(
      apb_pwdata_i
  )));

  no_wait_states_a :
  assert property (@(posedge clk) disable iff (!rst_n) apb_access && $past(
      apb_setup
  ) |-> apb_pready_o);

  not_ready_in_reset_a :
  assert property (@(posedge clk) !rst_n |-> apb_pready_o !== 1'b1);

  error_in_access_only_a :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr_o |-> apb_access);

  error_on_unmapped_a :
  assert property (@(posedge clk) disable iff (!rst_n) apb_access && $past(
      apb_setup
  ) |-> apb_pslverr_o == !mapped(
      apb_paddr_i
  ));

  unmapped_reads_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_access && !apb_pwrite_i && apb_pslverr_o |-> apb_prdata_o == '0);

  // Read data against the register contents
  // The read mux is split over the setup and access phases, so these compare
  // the data of a completed read with the registers as they stood in its
  // setup phase.
  localparam int MAP_SEL_REGS = 8;

  logic                                    read_done;
  logic [APB_DATA_W-1:0]                   ctrl_read;
  logic [APB_DATA_W-1:0]                   scrub_rows_read;
  logic [APB_DATA_W-1:0]                   init_length_read;
  logic [MAP_SEL_REGS-1:0][APB_DATA_W-1:0] map_sel_read;
  logic [APB_DATA_W-1:0] map_sel_word;

  assign read_done = apb_access && apb_pready_o && !apb_pwrite_i;

  always_comb begin
    ctrl_read        = '0;
    ctrl_read[2:1]   = {regs_refresh_o.same_bank, regs_refresh_o.enable};
    scrub_rows_read  = {regs_scrub_o.row_last, regs_scrub_o.row_first};
    init_length_read = APB_DATA_W'(regs_init_length_o);
    map_sel_read     = '0;
    for (int field = 0; field < MAP_FIELDS; field++) begin
      map_sel_read[field/4][8*(field%4)+:MAP_SEL_W] = regs_map_o.sel[field];
    end
  end

  // A $past of a select by a live index does not build in the coverage run
  assign map_sel_word = map_sel_read[offset[4:2]];

  id_read_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_done && (offset == 'h000) |-> apb_prdata_o == 32'h4D43_0001);

  ctrl_read_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_done && (offset == 'h004) |-> apb_prdata_o == $past(ctrl_read));

  init_length_read_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_done && (offset == 'h014) |-> apb_prdata_o == $past(init_length_read));

  scrub_rows_read_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_done && (offset == 'h088) |-> apb_prdata_o == $past(scrub_rows_read));

  map_sel_read_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_done && (offset >= 'h200) && (offset <= 'h21C) |-> apb_prdata_o == $past(map_sel_word));

  writes_read_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_access && apb_pready_o && apb_pwrite_i |-> apb_prdata_o == '0);

  // Delivered configuration
  init_start_pulse_a :
  assert property (@(posedge clk) disable iff (!rst_n) regs_init_start_o |=> !regs_init_start_o);

  debt_limit_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_refresh_o.debt_limit >= DEBT_W'(1)
    && regs_refresh_o.debt_limit <= DEBT_W'(MAX_REFRESH_DEBT));

  scrub_period_nonzero_a :
  assert property (@(posedge clk) disable iff (!rst_n) regs_scrub_o.period != '0);

  init_length_written_a :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      regs_init_length_o
  ) |-> $past(
      apb_access && apb_pwrite_i
  ));

  // Writes land in the register at their address. The write decode is
  // registered in the setup phase, so these compare it with the address of
  // the access phase.
  logic scrub_write;
  logic refresh_write;
  logic timing_write;
  logic map_write;

  assign scrub_write = apb_write_done && (offset >= 'h080) && (offset <= 'h088);
  assign refresh_write = apb_write_done && ((offset == 'h004) || (offset == 'h01C));
  assign timing_write = apb_write_done && (offset >= 'h100) && (offset <= 'h158);
  assign map_write = apb_write_done && (offset >= 'h200) && (offset <= 'h21C);

  scrub_by_write_a :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      regs_scrub_o
  ) |-> $past(
      scrub_write
  ));

  scrub_rows_written_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_write_done && (offset == 'h088) |=> regs_scrub_o.row_first == $past(
      apb_pwdata_i[15:0]
  ) && regs_scrub_o.row_last == $past(
      apb_pwdata_i[31:16]
  ));

  refresh_by_write_a :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      regs_refresh_o
  ) |-> $past(
      refresh_write
  ));

  refresh_enable_written_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_write_done && (offset == 'h004) |=> regs_refresh_o.enable == $past(
      apb_pwdata_i[1]
  ));

  timing_by_write_a :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      regs_timing_o
  ) |-> $past(
      timing_write
  ));

  map_by_write_a :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(regs_map_o) |-> $past(map_write));

  // Interrupt raised only by an event or a write of IRQ_ENABLE
  logic [NUM_SUBCH-1:0] irq_cause;

  for (genvar sub = 0; sub < NUM_SUBCH; sub++) begin : g_cause
    assign irq_cause[sub] = sub_regs_status_i[sub].phy_error || sub_regs_status_i[sub].refresh_lost
                            || log_regs_mark_i[sub].valid || sub_regs_status_i[sub].rh_hot
                            || sub_regs_failed_i[sub];
  end

  irq_needs_cause_a :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      regs_cpu_irq_o
  ) |-> $past(
      irq_cause != '0 || log_regs_record_added_i
  ) || $past(
      apb_access && apb_pwrite_i
  ));

  // Failed chip changes only by a write or by a mark of the error log
  // The map write pulse marks exactly the completed writes of MAP_SEL
  map_write_in_access_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_map_write_o == (apb_access && apb_pready_o && apb_pwrite_i
                         && (apb_paddr_i[APB_ADDR_W-1:5] == (APB_ADDR_W - 5)'('h200 >> 5))));

  for (genvar sub = 0; sub < NUM_SUBCH; sub++) begin : g_failed_chip
    failed_chip_cause_a :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        regs_failed_chip_o[sub]
    ) |-> $past(
        apb_write_done && (offset == APB_ADDR_W'('h040 + 4 * sub)) || log_regs_mark_i[sub].valid
    ));

    mark_applied_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      log_regs_mark_i[sub].valid && !regs_failed_chip_o[sub].valid
      && !(apb_access && apb_pwrite_i) |=> regs_failed_chip_o[sub] == $past(
        log_regs_mark_i[sub]
    ));

    mark_kept_out_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      log_regs_mark_i[sub].valid && regs_failed_chip_o[sub].valid
      && !(apb_access && apb_pwrite_i) |=> $stable(
        regs_failed_chip_o[sub]
    ));
  end

endmodule

bind mch_regs mch_regs_chk #(
    .NUM_HOSTS   (NUM_HOSTS),
    .NUM_CHANNELS(NUM_CHANNELS)
) u_chk (.*);
