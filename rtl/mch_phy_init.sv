// Init table player. Once the PHY reports init complete, software has pulsed
// start, the reset guard has run out and the alert is high, entries 0 to
// length-1 are read one at a time, one entry ahead of the one in use, each
// command is handed to the slot formatter for slot 0, and the entry's wait
// count runs before the next one.
// Done follows one replay window later and once the registered alert is
// high, so that an alert of the last entry has ended, and then stays high
// until reset.
module mch_phy_init
  import mch_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             dfi_init_complete_i,
    input  logic                             seq_init_alert_n_i,
    input  logic            [           7:0] regs_init_window_i,
    input  logic                             regs_init_start_i,
    input  logic            [  INIT_IDX_W:0] regs_init_length_i,
    output logic            [INIT_IDX_W-1:0] init_regs_index_o,
    input  mch_init_entry_t                  regs_init_entry_i,
    output mch_dfi_cmd_t                     init_seq_cmd_o,
    output logic                             init_seq_done_o,
    output logic                             init_seq_reset_guard_o
);

  localparam logic [INIT_IDX_W:0] TABLE_SIZE = (INIT_IDX_W + 1)'(INIT_ENTRIES);

  // A replayed REFab may still run when a reset cuts a recovery short, so
  // the table waits at least its tRFC at the reset timing set
  localparam int RESET_GUARD_CYCLES = 128;
  localparam int RESET_GUARD_W = $clog2(RESET_GUARD_CYCLES + 1);

  typedef enum logic [2:0] {
    INIT_IDLE,
    INIT_ISSUE,
    INIT_WAIT,
    INIT_SETTLE,
    INIT_ALERT,
    INIT_DONE
  } init_state_e;

  init_state_e                     state_q;
  init_state_e                     state_next;
  logic                            start_pending_q;
  logic        [   INIT_IDX_W-1:0] index_q;
  logic        [       WAIT_W-1:0] wait_q;
  logic        [     INIT_IDX_W:0] length;
  logic        [RESET_GUARD_W-1:0] guard_q;
  logic        [              7:0] settle_q;
  logic                            last_entry;
  logic                            begin_table;
  logic                            next_entry;

  // Lengths past the table play the whole table
  assign length = (regs_init_length_i > TABLE_SIZE) ? TABLE_SIZE : regs_init_length_i;
  assign last_entry = ({1'b0, index_q} + (INIT_IDX_W + 1)'(1)) >= length;

  assign begin_table = (state_q == INIT_IDLE) && dfi_init_complete_i
                       && (start_pending_q || regs_init_start_i)
                       && (guard_q == RESET_GUARD_W'(RESET_GUARD_CYCLES)) && seq_init_alert_n_i;
  assign next_entry  = ((state_q == INIT_ISSUE) && (regs_init_entry_i.wait_cycles == '0))
                       || ((state_q == INIT_WAIT) && (wait_q == WAIT_W'(1)));

  always_comb begin
    state_next = state_q;
    unique case (state_q)
      INIT_IDLE: begin
        if (begin_table) begin
          state_next = (length == '0) ? INIT_SETTLE : INIT_ISSUE;
        end
      end
      INIT_ISSUE, INIT_WAIT: begin
        if (next_entry) begin
          state_next = last_entry ? INIT_SETTLE : INIT_ISSUE;
        end else begin
          state_next = INIT_WAIT;
        end
      end
      INIT_SETTLE: begin
        if (settle_q == '0) begin
          state_next = INIT_ALERT;
        end
      end
      INIT_ALERT: begin
        if (seq_init_alert_n_i) begin
          state_next = INIT_DONE;
        end
      end
      INIT_DONE: state_next = INIT_DONE;
      default:   state_next = INIT_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= INIT_IDLE;
    end else begin
      state_q <= state_next;
    end
  end

  // Reset guard
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_q <= '0;
    end else if (guard_q != RESET_GUARD_W'(RESET_GUARD_CYCLES)) begin
      guard_q <= guard_q + RESET_GUARD_W'(1);
    end
  end

  // Replay window after the last entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (state_q != INIT_SETTLE) begin
      settle_q <= regs_init_window_i;
    end else if (settle_q != '0) begin
      settle_q <= settle_q - 8'd1;
    end
  end

  // A start before init complete waits for it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_pending_q <= 1'b0;
    end else if (state_q != INIT_IDLE) begin
      start_pending_q <= 1'b0;
    end else if (regs_init_start_i) begin
      start_pending_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= '0;
    end else if (next_entry && !last_entry) begin
      index_q <= index_q + INIT_IDX_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (state_q == INIT_ISSUE) begin
      wait_q <= regs_init_entry_i.wait_cycles;
    end else if (state_q == INIT_WAIT) begin
      wait_q <= wait_q - WAIT_W'(1);
    end
  end

  always_comb begin
    init_seq_cmd_o = '0;
    if (state_q == INIT_ISSUE) begin
      init_seq_cmd_o.cmd     = regs_init_entry_i.cmd;
      init_seq_cmd_o.bg      = regs_init_entry_i.bg;
      init_seq_cmd_o.bank    = regs_init_entry_i.bank;
      init_seq_cmd_o.mr_addr = regs_init_entry_i.mr_addr;
      init_seq_cmd_o.mr_op   = regs_init_entry_i.mr_op;
    end
  end

  // The register file returns an entry a cycle after its index, so we ask
  // for the entry after the active one, and for entry 0 while idle
  assign init_regs_index_o = (state_q == INIT_IDLE) ? '0 : index_q + INIT_IDX_W'(1);
  assign init_seq_reset_guard_o = (guard_q != RESET_GUARD_W'(RESET_GUARD_CYCLES));
  // The DIMM drops every command while an init alert is still low, and no
  // recovery would replay them, so done waits for the alert to end
  assign init_seq_done_o = (state_q == INIT_DONE) || ((state_q == INIT_ALERT) && seq_init_alert_n_i);

endmodule
