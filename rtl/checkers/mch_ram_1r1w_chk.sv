// Checker for mch_ram_1r1w
module mch_ram_1r1w_chk #(
    parameter  int DEPTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              wr_en_i,
    input logic [ADDR_W-1:0] wr_addr_i,
    input logic              rd_en_i,
    input logic [ADDR_W-1:0] rd_addr_i
);

  // The wrapper has no reset, so the checks wait for known enables
  known_write_address_a :
  assert property (@(posedge clk) disable iff ($isunknown(
      wr_en_i
  )) wr_en_i |-> !$isunknown(
      wr_addr_i
  ));

  known_read_address_a :
  assert property (@(posedge clk) disable iff ($isunknown(
      rd_en_i
  )) rd_en_i |-> !$isunknown(
      rd_addr_i
  ));

  if (DEPTH != (1 << ADDR_W)) begin : g_range
    write_in_range_a :
    assert property (@(posedge clk) disable iff ($isunknown(
        wr_en_i
    )) wr_en_i |-> wr_addr_i < ADDR_W'(DEPTH));

    read_in_range_a :
    assert property (@(posedge clk) disable iff ($isunknown(
        rd_en_i
    )) rd_en_i |-> rd_addr_i < ADDR_W'(DEPTH));
  end

endmodule

bind mch_ram_1r1w mch_ram_1r1w_chk #(.DEPTH(DEPTH)) u_chk (.*);
