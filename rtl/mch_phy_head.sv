// Head-state table of one subchannel: the open bank rows as they stood just
// before the oldest unretired command. It follows the commands that retire
// from the replay window, several a cycle and in window order, and the
// recovery reopens these rows after its precharge. The retired commands are
// registered before they update the table, which keeps the window's head read
// off the 32 bank rows. The table is read only at a precharge, and nothing
// retires in the two cycles before one, so the extra cycle is never seen.
module mch_phy_head
  import mch_pkg::*;
#(
    parameter int RETIRE_LANES = 4
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic         [RETIRE_LANES-1:0]             window_head_valid_i,
    input  mch_dfi_cmd_t [RETIRE_LANES-1:0]             window_head_cmd_i,
    input  logic         [RETIRE_LANES-1:0][HOST_W-1:0] window_head_host_i,
    output logic         [   NUM_BANKS-1:0]             head_seq_open_o,
    output logic         [   NUM_BANKS-1:0][ ROW_W-1:0] head_seq_row_o,
    output logic         [   NUM_BANKS-1:0][HOST_W-1:0] head_seq_host_o
);

  logic         [   NUM_BANKS-1:0]             open_q;
  logic         [   NUM_BANKS-1:0][ ROW_W-1:0] row_q;
  logic         [   NUM_BANKS-1:0][HOST_W-1:0] host_q;

  // Retired commands of the last cycle
  logic         [RETIRE_LANES-1:0]             retired_q;
  mch_dfi_cmd_t [RETIRE_LANES-1:0]             retired_cmd_q;
  logic         [RETIRE_LANES-1:0][HOST_W-1:0] retired_host_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retired_q <= '0;
    end else if ((|window_head_valid_i) || (|retired_q)) begin
      retired_q <= window_head_valid_i;
    end
  end

  // The fields load in every cycle, because only the valid flags above say
  // which of them retired. An enable from the retirement, which comes late
  // from the read beats, would reach every field bit.
  always_ff @(posedge clk) begin
    retired_cmd_q  <= window_head_cmd_i;
    retired_host_q <= window_head_host_i;
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    localparam logic [BG_W-1:0] GROUP = BG_W'(b >> BANK_W);
    localparam logic [BANK_W-1:0] BANK = BANK_W'(b);

    logic [RETIRE_LANES-1:0] opens;
    logic [RETIRE_LANES-1:0] closes;
    logic                    open_next;

    for (genvar i = 0; i < RETIRE_LANES; i++) begin : g_lane
      mch_cmd_e command;
      logic     same_bank;
      logic     here;

      assign command = retired_cmd_q[i].cmd;
      assign same_bank = (retired_cmd_q[i].bank == BANK);
      assign here = (retired_cmd_q[i].bg == GROUP) && same_bank;
      assign opens[i] = retired_q[i] && (command == CMD_ACT) && here;
      assign closes[i] = retired_q[i]
                         && ((command == CMD_PREAB) || ((command == CMD_PRESB) && same_bank)
                             || ((command == CMD_PRE) && here));
    end

    // Later lanes hold younger retirements
    always_comb begin
      open_next = open_q[b];
      for (int i = 0; i < RETIRE_LANES; i++) begin
        if (opens[i]) begin
          open_next = 1'b1;
        end else if (closes[i]) begin
          open_next = 1'b0;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_q[b] <= 1'b0;
      end else if ((|opens) || (|closes)) begin
        open_q[b] <= open_next;
      end
    end

    logic [ ROW_W-1:0] row_next;
    logic [HOST_W-1:0] host_next;

    always_comb begin
      row_next  = row_q[b];
      host_next = host_q[b];
      for (int i = 0; i < RETIRE_LANES; i++) begin
        if (opens[i]) begin
          row_next  = retired_cmd_q[i].row;
          host_next = retired_host_q[i];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (|opens) begin
        row_q[b]  <= row_next;
        host_q[b] <= host_next;
      end
    end
  end

  assign head_seq_open_o = open_q;
  assign head_seq_row_o  = row_q;
  assign head_seq_host_o = host_q;

endmodule
