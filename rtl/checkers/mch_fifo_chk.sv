// Checker for mch_fifo
module mch_fifo_chk #(
    parameter  int WIDTH      = 32,
    parameter  int DEPTH      = 4,
    parameter  int PUSH_PORTS = 1,
    localparam int COUNT_W    = $clog2(DEPTH + 1),
    localparam int ADDR_W     = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [PUSH_PORTS-1:0]            push_valid_i,
    input logic [PUSH_PORTS-1:0][WIDTH-1:0] push_data_i,
    input logic [PUSH_PORTS-1:0]            push_ready_o,
    input logic                             pop_valid_o,
    input logic [     WIDTH-1:0]            pop_data_o,
    input logic                             pop_ready_i,
    input logic [   COUNT_W-1:0]            count_o,
    input logic [    ADDR_W-1:0]            write_pointer_q,
    input logic [    ADDR_W-1:0]            read_pointer_q
);

  logic [PUSH_PORTS-1:0] push_fire;
  logic                  pop_fire;
  int                    pushes;

  assign push_fire = push_valid_i & push_ready_o;
  assign pop_fire  = pop_valid_o && pop_ready_i;

  always_comb begin
    pushes = 0;
    for (int port = 0; port < PUSH_PORTS; port++) begin
      pushes += int'(push_fire[port]);
    end
  end

  count_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) count_o <= COUNT_W'(DEPTH));

  ready_when_not_full_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_ready_o[0] == (count_o != COUNT_W'(DEPTH)));

  no_pop_when_empty_a :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid_o |-> count_o != '0);

  count_follows_transfers_a :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> int'(count_o) == $past(
      int'(count_o) + pushes - int'(pop_fire)
  ));

  // Pointers stay on the entries, which the guarded read relies on
  if (DEPTH != (1 << ADDR_W)) begin : g_pointer_range
    write_pointer_in_range_a :
    assert property (@(posedge clk) disable iff (!rst_n) write_pointer_q <= ADDR_W'(DEPTH - 1));

    read_pointer_in_range_a :
    assert property (@(posedge clk) disable iff (!rst_n) read_pointer_q <= ADDR_W'(DEPTH - 1));
  end

  head_holds_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_valid_o && !pop_ready_i |=> pop_valid_o && pop_data_o == $past(
      pop_data_o
  ));

  // Ports in order, a port refused only while the lower pushes fill the FIFO
  for (genvar port = 1; port < PUSH_PORTS; port++) begin : g_port
    ready_in_port_order_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      push_ready_o[port] |-> push_ready_o[port-1]);

    refused_only_when_full_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      push_valid_i[port] && !push_ready_o[port]
      |-> int'(count_o) + int'($countones(
        push_fire[port-1:0]
    )) == DEPTH);
  end

  // Data order against a queue model, lower ports first
  logic [WIDTH-1:0] model_q[$];
  logic [WIDTH-1:0] model_head;

  always_comb begin
    model_head = '0;
    if (model_q.size() != 0) begin
      model_head = model_q[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q.delete();
    end else begin
      if (pop_fire && model_q.size() != 0) begin
        void'(model_q.pop_front());
      end
      for (int port = 0; port < PUSH_PORTS; port++) begin
        if (push_fire[port]) begin
          model_q.push_back(push_data_i[port]);
        end
      end
    end
  end

  pop_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) pop_fire |-> pop_data_o == model_head);

endmodule

bind mch_fifo mch_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .PUSH_PORTS(PUSH_PORTS)
) u_chk (.*);
