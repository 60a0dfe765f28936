// First-word fall-through FIFO in flops, with one or more push ports
module mch_fifo #(
    parameter  int WIDTH      = 32,
    parameter  int DEPTH      = 4,
    parameter  int PUSH_PORTS = 1,
    parameter  bit HEAD_FLOPS = 1'b0,
    localparam int COUNT_W    = $clog2(DEPTH + 1)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [PUSH_PORTS-1:0]            push_valid_i,
    input  logic [PUSH_PORTS-1:0][WIDTH-1:0] push_data_i,
    output logic [PUSH_PORTS-1:0]            push_ready_o,
    output logic                             pop_valid_o,
    output logic [     WIDTH-1:0]            pop_data_o,
    input  logic                             pop_ready_i,
    output logic [   COUNT_W-1:0]            count_o
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int SUM_W = COUNT_W + 1;
  localparam int FLOP_LIMIT_BITS = 4096;
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);

  logic [PUSH_PORTS-1:0]             push_fire;
  logic [  PUSH_PORTS:0][ SUM_W-1:0] filled;
  logic [PUSH_PORTS-1:0][ADDR_W-1:0] push_slot;
  logic [  PUSH_PORTS:0][ADDR_W-1:0] slot_chain;
  logic                              pop_fire;
  logic [   COUNT_W-1:0]             count_q;
  logic [     WIDTH-1:0]             entry_q         [DEPTH];
  logic [    ADDR_W-1:0]             write_pointer_q;
  logic [    ADDR_W-1:0]             read_pointer_q;

  // Push ports in order. Port p takes the entry after those of the lower
  // ports that push in the same cycle, so a higher port is the one refused
  // when room runs out. Room is counted before the pop of the same cycle.
  assign filled[0] = SUM_W'(count_q);
  assign slot_chain[0] = write_pointer_q;

  for (genvar port = 0; port < PUSH_PORTS; port++) begin : g_port
    assign push_ready_o[port] = (filled[port] < SUM_W'(DEPTH));
    assign push_fire[port] = push_valid_i[port] && push_ready_o[port];
    assign filled[port+1] = filled[port] + SUM_W'(push_fire[port]);
    assign push_slot[port] = slot_chain[port];
    assign slot_chain[port+1] = !push_fire[port] ? slot_chain[port] :
        (slot_chain[port] == LAST_ADDR) ? '0 : slot_chain[port] + ADDR_W'(1);
  end

  assign pop_fire = pop_valid_o && pop_ready_i;
  assign count_o  = count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if ((push_fire != '0) || pop_fire) begin
      count_q <= COUNT_W'(filled[PUSH_PORTS] - SUM_W'(pop_fire));
    end
  end

  // Flops only, a deeper FIFO would need the RAM wrapper
  if (WIDTH * DEPTH > FLOP_LIMIT_BITS) begin : g_too_large
    $error("mch_fifo holds at most FLOP_LIMIT_BITS bits in flops");
  end

  assign pop_valid_o = (count_q != '0);

  // A depth that is not a power of two leaves pointer codes past the last
  // entry. The pointers never take them, but the read is guarded so that
  // simulation and the netlist agree on them.
  if (HEAD_FLOPS) begin : g_head_flops
    // The head is kept in flops, so that a FIFO at the ports drives them with
    // no read mux. The flops load the entry that the read pointer names after
    // this cycle, taking this cycle's push into that entry into account.
    logic [ADDR_W-1:0] read_pointer_step;
    logic [ WIDTH-1:0] entry_stay;
    logic [ WIDTH-1:0] head_stay;
    logic [ WIDTH-1:0] head_step;
    logic [ WIDTH-1:0] head_q;

    assign read_pointer_step = (read_pointer_q == LAST_ADDR) ? '0 : read_pointer_q + ADDR_W'(1);

    if (DEPTH == (1 << ADDR_W)) begin : g_stay_whole
      assign entry_stay = entry_q[read_pointer_q];
    end else begin : g_stay_guarded
      assign entry_stay = (read_pointer_q <= LAST_ADDR) ? entry_q[read_pointer_q] : '0;
    end

    always_comb begin
      head_stay = entry_stay;
      head_step = entry_q[read_pointer_step];
      for (int port = 0; port < PUSH_PORTS; port++) begin
        if (push_fire[port] && (push_slot[port] == read_pointer_q)) begin
          head_stay = push_data_i[port];
        end
        if (push_fire[port] && (push_slot[port] == read_pointer_step)) begin
          head_step = push_data_i[port];
        end
      end
    end

    always_ff @(posedge clk) begin
      if ((push_fire != '0) || pop_fire) begin
        head_q <= pop_fire ? head_step : head_stay;
      end
    end

    assign pop_data_o = head_q;
  end else if (DEPTH == (1 << ADDR_W)) begin : g_read_whole
    assign pop_data_o = entry_q[read_pointer_q];
  end else begin : g_read_guarded
    assign pop_data_o = (read_pointer_q <= LAST_ADDR) ? entry_q[read_pointer_q] : '0;
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < PUSH_PORTS; port++) begin
      if (push_fire[port]) begin
        entry_q[push_slot[port]] <= push_data_i[port];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (push_fire != '0) begin
      write_pointer_q <= slot_chain[PUSH_PORTS];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
    end else if (pop_fire) begin
      read_pointer_q <= (read_pointer_q == LAST_ADDR) ? '0 : read_pointer_q + ADDR_W'(1);
    end
  end

endmodule
