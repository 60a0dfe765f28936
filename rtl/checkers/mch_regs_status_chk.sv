// Checker for mch_regs_status
module mch_regs_status_chk
  import mch_pkg::*;
#(
    parameter  int NUM_CHANNELS = 2,
    localparam int NUM_SUBCH    = NUM_CHANNELS * SUBCH_PER_CHANNEL,
    localparam int WORD_W       = APB_ADDR_W - 2
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic            [     WORD_W-1:0]                    apb_word_i,
    input logic                                                 apb_write_i,
    input logic                                                 hit_chip_errors,
    input logic            [IRQ_SOURCES-1:0]                    apb_wdata_i,
    input logic                                                 status_cpu_irq_o,
    input logic            [ APB_DATA_W-1:0]                    status_scalar_value_o,
    input logic                                                 log_regs_record_valid_i,
    input logic            [     ADDR_W-1:0]                    log_regs_record_line_i,
    input mch_sub_status_t [  NUM_SUBCH-1:0]                    sub_regs_status_i,
    input logic            [  NUM_SUBCH-1:0]                    sub_regs_failed_i,
    input logic            [  NUM_SUBCH-1:0]                    sub_regs_alert_i,
    input logic            [  NUM_SUBCH-1:0]                    rh_hot,
    input logic            [  NUM_SUBCH-1:0]                    failed_seen_q,
    input logic            [  NUM_SUBCH-1:0][ALERT_COUNT_W-1:0] alert_count_q,
    input logic                                                 regs_log_pop_o,
    input logic            [  NUM_SUBCH-1:0][    NUM_CHIPS-1:0] regs_log_count_clear_o,
    input logic            [IRQ_SOURCES-1:0]                    irq_event,
    input logic            [IRQ_SOURCES-1:0]                    irq_clear,
    input logic            [IRQ_SOURCES-1:0]                    irq_status_q,
    input logic            [IRQ_SOURCES-1:0]                    irq_enable_q,
    input logic            [  NUM_SUBCH-1:0][              7:0] lost_ticks_q,
    input logic            [  NUM_SUBCH-1:0][             31:0] scrub_count_q,
    input logic            [  NUM_SUBCH-1:0][              7:0] rh_events_q
);

  localparam logic [WORD_W-1:0] IRQ_STATUS_WORD = WORD_W'('h00C >> 2);
  localparam logic [WORD_W-1:0] IRQ_ENABLE_WORD = WORD_W'('h010 >> 2);
  localparam logic [WORD_W-1:0] RECORD_POP_WORD = WORD_W'('h070 >> 2);
  localparam logic [WORD_W-1:0] RECORD_LINE_LO_WORD = WORD_W'('h07C >> 2);
  localparam logic [WORD_W-1:0] RECORD_LINE_HI_WORD = WORD_W'('h0A0 >> 2);

  // Interrupt status, write one to clear, an event wins over its clear
  irq_status_update_a :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> irq_status_q == (($past(
      irq_status_q
  ) & ~$past(
      irq_clear
  )) | $past(
      irq_event
  )));

  irq_clear_by_write_only_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    irq_clear != '0 |-> apb_write_i && apb_word_i == IRQ_STATUS_WORD);

  // The write decode is registered in the setup phase and must still match
  // the address of the access phase
  irq_clear_on_write_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_write_i && apb_word_i == IRQ_STATUS_WORD |-> irq_clear == apb_wdata_i);

  irq_enable_written_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_write_i && apb_word_i == IRQ_ENABLE_WORD |=> irq_enable_q == $past(
      apb_wdata_i
  ));

  irq_enable_by_write_a :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      irq_enable_q
  ) |-> $past(
      apb_write_i && apb_word_i == IRQ_ENABLE_WORD
  ));

  irq_row_hammer_on_event_a :
  assert property (@(posedge clk) disable iff (!rst_n) irq_event[IRQ_ROW_HAMMER] == (rh_hot != '0));

  // A subchannel fails once, so its flag rises once
  irq_subch_failed_on_rise_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    irq_event[IRQ_SUBCH_FAILED] == ((sub_regs_failed_i & ~failed_seen_q) != '0));

  failed_sticky_a :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (sub_regs_failed_i & $past(
      sub_regs_failed_i
  )) == $past(
      sub_regs_failed_i
  ));

  irq_output_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    status_cpu_irq_o == ((irq_status_q & irq_enable_q) != '0));

  // Line address of the oldest record, zero when the queue is empty
  logic [63:0] line_read;

  assign line_read = log_regs_record_valid_i ? 64'(log_regs_record_line_i) : '0;

  record_line_lo_read_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_word_i == RECORD_LINE_LO_WORD |-> status_scalar_value_o == line_read[31:0]);

  record_line_hi_read_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_word_i == RECORD_LINE_HI_WORD |-> status_scalar_value_o == line_read[63:32]);

  // Error-log requests come from writes only
  pop_by_write_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_log_pop_o |-> apb_write_i && apb_word_i == RECORD_POP_WORD && apb_wdata_i[0]);

  count_clear_one_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(regs_log_count_clear_o));

  count_clear_by_write_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_log_count_clear_o != '0 |-> apb_write_i);

  // and leave in the access phase of that write
  pop_on_write_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_write_i && apb_word_i == RECORD_POP_WORD && apb_wdata_i[0] |-> regs_log_pop_o);

  count_clear_on_write_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_write_i && hit_chip_errors |-> regs_log_count_clear_o != '0);

  // Lost ticks saturate, scrub counts wrap
  for (genvar sub = 0; sub < NUM_SUBCH; sub++) begin : g_sub
    lost_ticks_count_a :
    assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> lost_ticks_q[sub] == (($past(
        sub_regs_status_i[sub].refresh_lost
    ) && $past(
        lost_ticks_q[sub]
    ) != 8'hFF) ? $past(
        lost_ticks_q[sub]
    ) + 8'd1 : $past(
        lost_ticks_q[sub]
    )));

    alert_count_a :
    assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> alert_count_q[sub] == (($past(
        sub_regs_alert_i[sub]
    ) && $past(
        alert_count_q[sub]
    ) != {ALERT_COUNT_W{1'b1}}) ? $past(
        alert_count_q[sub]
    ) + ALERT_COUNT_W'(1) : $past(
        alert_count_q[sub]
    )));

    rh_events_count_a :
    assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> rh_events_q[sub] == (($past(
        sub_regs_status_i[sub].rh_hot
    ) && $past(
        rh_events_q[sub]
    ) != 8'hFF) ? $past(
        rh_events_q[sub]
    ) + 8'd1 : $past(
        rh_events_q[sub]
    )));

    scrub_count_a :
    assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> scrub_count_q[sub] == $past(
        scrub_count_q[sub]
    ) + 32'($past(
        sub_regs_status_i[sub].scrub_done
    )));
  end

endmodule

bind mch_regs_status mch_regs_status_chk #(.NUM_CHANNELS(NUM_CHANNELS)) u_chk (.*);
