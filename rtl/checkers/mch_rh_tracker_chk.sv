// Assertions on the row-hammer tracker
module mch_rh_tracker_chk
  import mch_pkg::*;
#(
    parameter  int RH_ENTRIES = 16,
    localparam int ENTRY_W    = ROW_W + 2 * RH_COUNT_W
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input mch_rh_cfg_t                              regs_rh_cfg_i,
    input mch_act_report_t                          phy_rh_act_i,
    input mch_rfm_t                                 ref_rh_rfm_i,
    input mch_hot_rows_t                            rh_sched_hot_o,
    input logic                                     rh_sched_hot_full_o,
    input mch_rfm_t                                 rh_ref_rfm_req_o,
    input mch_event_t                               rh_log_event_o,
    input logic                                     rh_regs_hot_o,
    input logic                                     act_take,
    input mch_rh_op_t                               issue_op,
    input mch_rh_op_t                               update_op_q,
    input mch_rh_op_t                               write_op_q,
    input logic            [        RH_COUNT_W-1:0] write_rise_q,
    input logic            [    RH_ENTRY_IDX_W-1:0] write_index_q,
    input logic            [RH_ENTRIES*ENTRY_W-1:0] write_word_q,
    input logic            [        RH_ENTRIES-1:0] hit,
    input mch_hot_entry_t  [       RH_HOT_ROWS-1:0] hot_q,
    input mch_hot_wait_t                            waiting_q,
    input mch_hot_wait_t                            entering,
    input logic            [       RH_HOT_ROWS-1:0] enter,
    input logic                                     wait_check,
    input logic            [       RH_HOT_ROWS-1:0] claim,
    input logic            [       RH_HOT_ROWS-1:0] release_issue
);

  logic [RH_COUNT_W-1:0] limit_expected;
  logic [RH_COUNT_W-1:0] write_count;
  logic [RH_COUNT_W-1:0] write_ref;
  logic [   ENTRY_W-1:0] write_entry;

  // Entry written back, with its count above its reference in the low bits
  assign write_entry = write_word_q[write_index_q*ENTRY_W+:ENTRY_W];
  assign write_count = write_entry[2*RH_COUNT_W-1:RH_COUNT_W];
  assign write_ref   = write_entry[RH_COUNT_W-1:0];
  logic [RH_HOT_ROWS-1:0] rfm_covers;
  logic [RH_HOT_ROWS-1:0] in_use;
  logic [RH_HOT_ROWS-1:0] held;
  logic [RH_HOT_ROWS-1:0] request_bank;

  assign limit_expected = (regs_rh_cfg_i.limit == '0) ? RH_COUNT_W'(1) : regs_rh_cfg_i.limit;

  for (genvar h = 0; h < RH_HOT_ROWS; h++) begin : g_flags
    assign rfm_covers[h] = ref_rh_rfm_i.valid && (ref_rh_rfm_i.all_bank
                                                  || (hot_q[h].bank_id[BANK_W-1:0] == ref_rh_rfm_i.bank));
    assign in_use[h] = (hot_q[h].state != HOT_FREE);
    assign held[h] = (hot_q[h].state == HOT_HELD);
    assign request_bank[h] = (hot_q[h].bank_id == {rh_ref_rfm_req_o.bg, rh_ref_rfm_req_o.bank});
  end

  // ACT reports, one per cycle, each through the pipeline in its own slot
  act_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) phy_rh_act_i.valid |-> !$isunknown(
      phy_rh_act_i
  ));

  act_takes_issue_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    act_take |-> (issue_op.valid && issue_op.is_act && (issue_op.row == phy_rh_act_i.row)
                  && (issue_op.bank_id == {phy_rh_act_i.bg, phy_rh_act_i.bank})
                  && (issue_op.scrub == phy_rh_act_i.scrub)));

  act_reaches_write_back_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    act_take |-> ##2 (write_op_q.valid && write_op_q.is_act
                      && (write_op_q.bank_id == $past(
      {phy_rh_act_i.bg, phy_rh_act_i.bank}, 2
  )) && (write_op_q.row == $past(
      phy_rh_act_i.row, 2
  )) && (write_op_q.scrub == $past(
      phy_rh_act_i.scrub, 2
  ))));

  stages_advance_a :
  assert property (@(posedge clk) disable iff (!rst_n) update_op_q.valid |=> (write_op_q == $past(
      update_op_q
  )));

  no_act_while_disabled_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !regs_rh_cfg_i.enable |-> !(issue_op.valid && issue_op.is_act));

  count_not_below_reference_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (write_op_q.valid && write_op_q.is_act) |-> (write_count > write_ref)
                                                 || (write_count == '1));

  rise_of_written_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (write_op_q.valid && write_op_q.is_act) |-> (write_rise_q == write_count - write_ref));

  one_hit_at_most_a :
  assert property (@(posedge clk) disable iff (!rst_n) update_op_q.valid |-> $onehot0(hit));

  // Hot table entries and the waiting row are distinct rows
  for (genvar h = 0; h < RH_HOT_ROWS; h++) begin : g_unique
    for (genvar g = h + 1; g < RH_HOT_ROWS; g++) begin : g_pair
      hot_rows_unique_a :
      assert property (@(posedge clk) disable iff (!rst_n)
        (in_use[h] && in_use[g]) |-> !((hot_q[h].bank_id == hot_q[g].bank_id)
                                       && (hot_q[h].row == hot_q[g].row)));
    end

    waiting_row_not_in_table_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      (in_use[h] && waiting_q.valid) |-> !((hot_q[h].bank_id == waiting_q.bank_id)
                                           && (hot_q[h].row == waiting_q.row)));
  end

  // A row enters from the hot check only when its rise has reached the limit
  direct_entry_over_limit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((|enter) && !waiting_q.valid) |-> (write_op_q.valid && write_op_q.is_act
                                        && ((write_count - write_ref) >= limit_expected)));

  waiting_entry_over_limit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    wait_check |-> (write_op_q.valid && write_op_q.is_act
                    && ((write_count - write_ref) >= limit_expected)));

  entry_only_into_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(enter) && ((enter & in_use) == '0));

  // A held row leaves only with an RFM covering its bank, and a claim needs a release
  for (genvar h = 0; h < RH_HOT_ROWS; h++) begin : g_release
    held_until_covering_rfm_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      (hot_q[h].state == HOT_HELD) |=> (hot_q[h].state == HOT_HELD) || $past(
        rfm_covers[h]
    ));

    claim_only_after_release_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      claim[h] |-> ((hot_q[h].state == HOT_RELEASED) || (hot_q[h].state == HOT_ISSUED)));

    release_issue_only_when_released_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      release_issue[h] |-> (hot_q[h].state == HOT_RELEASED) && !claim[h]);

    hold_shown_while_held_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      rh_sched_hot_o[h].valid == (hot_q[h].state == HOT_HELD));
  end

  // Outputs
  event_with_each_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n) rh_log_event_o.valid == $past(|enter));

  event_fields_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rh_log_event_o.valid |-> (rh_log_event_o.kind == EVT_ROW_HAMMER)
                             && (rh_log_event_o.dram.col == '0) && (rh_log_event_o.chip == '0)
                             && (rh_log_event_o.syndrome == '0));

  // Source 2 exactly for a row made hot by a scrub's ACT, whose host is 0
  event_source_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rh_log_event_o.valid |-> (rh_log_event_o.src == ($past(
      entering.scrub
  ) ? EVT_SRC_SCRUB : EVT_SRC_CMD)));

  scrub_act_host_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (phy_rh_act_i.valid && phy_rh_act_i.scrub) |-> !phy_rh_act_i.replayed
                                                   && (phy_rh_act_i.host == '0));

  irq_pulse_with_event_a :
  assert property (@(posedge clk) disable iff (!rst_n) rh_regs_hot_o == rh_log_event_o.valid);

  full_while_waiting_a :
  assert property (@(posedge clk) disable iff (!rst_n) rh_sched_hot_full_o == waiting_q.valid);

  request_while_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) rh_ref_rfm_req_o.valid == (|held));

  request_names_held_bank_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rh_ref_rfm_req_o.valid |-> (|(held & request_bank)));

endmodule

bind mch_rh_tracker mch_rh_tracker_chk #(.RH_ENTRIES(RH_ENTRIES)) u_chk (.*);
