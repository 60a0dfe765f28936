// First-word fall-through FIFO. Up to 4,096 bits it is built from flops,
// above that its storage is a RAM wrapper with a two-entry prefetch buffer
// in front of the output, which keeps a pop every cycle possible.
module mch_fifo #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push_valid_i,
    input  logic [  WIDTH-1:0] push_data_i,
    output logic               push_ready_o,
    output logic               pop_valid_o,
    output logic [  WIDTH-1:0] pop_data_o,
    input  logic               pop_ready_i,
    output logic [COUNT_W-1:0] count_o
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int FLOP_LIMIT_BITS = 4096;
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);

  logic               push_fire;
  logic               pop_fire;
  logic [COUNT_W-1:0] count_q;

  assign push_ready_o = (count_q != COUNT_W'(DEPTH));
  assign push_fire    = push_valid_i && push_ready_o;
  assign pop_fire     = pop_valid_o && pop_ready_i;
  assign count_o      = count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push_fire != pop_fire) begin
      count_q <= push_fire ? count_q + COUNT_W'(1) : count_q - COUNT_W'(1);
    end
  end

  if (WIDTH * DEPTH <= FLOP_LIMIT_BITS) begin : g_flops
    logic [WIDTH-1:0] entry_q[DEPTH];
    logic [ADDR_W-1:0] write_pointer_q;
    logic [ADDR_W-1:0] read_pointer_q;

    assign pop_valid_o = (count_q != '0);
    assign pop_data_o  = entry_q[read_pointer_q];

    always_ff @(posedge clk) begin
      if (push_fire) begin
        entry_q[write_pointer_q] <= push_data_i;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_pointer_q <= '0;
      end else if (push_fire) begin
        write_pointer_q <= (write_pointer_q == LAST_ADDR) ? '0 : write_pointer_q + ADDR_W'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_pointer_q <= '0;
      end else if (pop_fire) begin
        read_pointer_q <= (read_pointer_q == LAST_ADDR) ? '0 : read_pointer_q + ADDR_W'(1);
      end
    end

  end else begin : g_ram
    logic [ ADDR_W-1:0] ram_write_pointer_q;
    logic [ ADDR_W-1:0] ram_read_pointer_q;
    logic [COUNT_W-1:0] ram_count_q;
    logic               ram_write;
    logic               ram_read;
    logic               ram_read_pending_q;
    logic [  WIDTH-1:0] ram_read_data;
    logic               bypass;
    logic [        1:0] prefetch_count_q;
    logic [        1:0] prefetch_after_pop;
    logic [  WIDTH-1:0] prefetch_head_q;
    logic [  WIDTH-1:0] prefetch_tail_q;
    logic               prefetch_fill;
    logic [  WIDTH-1:0] prefetch_fill_data;

    // A push goes straight to the prefetch buffer when nothing older is in
    // the RAM or on its way out of it
    assign prefetch_after_pop = prefetch_count_q - {1'b0, pop_fire};
    assign bypass = push_fire && (ram_count_q == '0) && !ram_read_pending_q
                    && (prefetch_after_pop != 2'd2);
    assign ram_write = push_fire && !bypass;
    assign ram_read = (ram_count_q != '0)
                      && ((prefetch_count_q + {1'b0, ram_read_pending_q} < 2'd2) || pop_fire);

    mch_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk      (clk),
        .wr_en_i  (ram_write),
        .wr_addr_i(ram_write_pointer_q),
        .wr_data_i(push_data_i),
        .rd_en_i  (ram_read),
        .rd_addr_i(ram_read_pointer_q),
        .rd_data_o(ram_read_data)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_write_pointer_q <= '0;
      end else if (ram_write) begin
        ram_write_pointer_q <= (ram_write_pointer_q == LAST_ADDR) ?
            '0 : ram_write_pointer_q + ADDR_W'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_read_pointer_q <= '0;
      end else if (ram_read) begin
        ram_read_pointer_q <= (ram_read_pointer_q == LAST_ADDR) ?
            '0 : ram_read_pointer_q + ADDR_W'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_count_q <= '0;
      end else if (ram_write != ram_read) begin
        ram_count_q <= ram_write ? ram_count_q + COUNT_W'(1) : ram_count_q - COUNT_W'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_read_pending_q <= 1'b0;
      end else if (ram_read || ram_read_pending_q) begin
        ram_read_pending_q <= ram_read;
      end
    end

    // Prefetch buffer
    assign prefetch_fill      = ram_read_pending_q || bypass;
    assign prefetch_fill_data = ram_read_pending_q ? ram_read_data : push_data_i;
    assign pop_valid_o        = (prefetch_count_q != 2'd0);
    assign pop_data_o         = prefetch_head_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prefetch_count_q <= '0;
      end else if (prefetch_fill || pop_fire) begin
        prefetch_count_q <= prefetch_after_pop + {1'b0, prefetch_fill};
      end
    end

    always_ff @(posedge clk) begin
      if (prefetch_fill && (prefetch_after_pop == 2'd0)) begin
        prefetch_head_q <= prefetch_fill_data;
      end else if (pop_fire) begin
        prefetch_head_q <= prefetch_tail_q;
      end
    end

    always_ff @(posedge clk) begin
      if (prefetch_fill && (prefetch_after_pop == 2'd1)) begin
        prefetch_tail_q <= prefetch_fill_data;
      end
    end
  end

endmodule
