// Host arbiter at proof size with its age properties: one port, the first
// few slots and narrow settings
module mch_host_arbiter_formal
  import mch_pkg::*;
#(
    parameter  int NUM_HOSTS   = 2,
    parameter  int QUEUE_DEPTH = 2,
    parameter  int SLOTS_USED  = 2,
    parameter  int AGE_BOUND   = 12,
    parameter  int SETTING_W   = 2,
    localparam int SLOT_USED_W = (SLOTS_USED > 1) ? $clog2(SLOTS_USED) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [  NUM_HOSTS-1:0][SETTING_W-1:0] regs_quantum_i,
    input logic [  NUM_HOSTS-1:0][SETTING_W-1:0] regs_cap_rd_i,
    input logic [  NUM_HOSTS-1:0][SETTING_W-1:0] regs_cap_wr_i,
    input logic [  SETTING_W-1:0]                regs_age_limit_i,
    input logic [SLOT_USED_W-1:0]                watched_slot_i,

    input logic                         ingress_new_valid_i,
    input logic [      SLOT_USED_W-1:0] ingress_new_slot_i,
    input logic [$clog2(NUM_HOSTS)-1:0] ingress_new_host_i,
    input logic                         ingress_new_channel_i,
    input logic                         ingress_new_subch_i,
    input logic                         ingress_new_write_i,

    input mch_release_t [SUBCH_PER_CHANNEL-1:0] sub_arb_release_i,
    input logic         [SUBCH_PER_CHANNEL-1:0] sub_arb_wr_block_i,
    input logic                                 rsp_arb_cpl_release_i,

    output mch_slot_sel_t arb_ingress_grant_o
);

  localparam int NUM_PORTS = 1;

  // Narrow inputs keep the unused entries empty and the counters small
  mch_arb_cfg_t     arb_cfg;
  mch_ingress_new_t ingress_new;

  always_comb begin
    arb_cfg = '0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      arb_cfg.quantum[h] = 8'(regs_quantum_i[h]);
      arb_cfg.cap_rd[h]  = CREDIT_W'(regs_cap_rd_i[h]);
      arb_cfg.cap_wr[h]  = CREDIT_W'(regs_cap_wr_i[h]);
    end
    arb_cfg.age_limit    = AGE_W'(regs_age_limit_i);

    ingress_new          = '0;
    ingress_new.valid    = ingress_new_valid_i;
    ingress_new.slot     = SLOT_W'(ingress_new_slot_i);
    ingress_new.host     = HOST_W'(ingress_new_host_i);
    ingress_new.channel  = ingress_new_channel_i;
    ingress_new.subch    = ingress_new_subch_i;
    ingress_new.is_write = ingress_new_write_i;
  end

  // Headers and lines do not steer the arbiter, so they are tied off
  mch_insert_t [SUBCH_PER_CHANNEL-1:0] arb_sub_insert;
  logic        [           LINE_W-1:0] arb_sub_wdata;
  logic        [           MASK_W-1:0] arb_sub_wmask;
  logic                                arb_rsp_cpl_valid;
  mch_rsp_t                            arb_rsp_cpl;

  mch_host_arbiter #(
      .NUM_HOSTS  (NUM_HOSTS),
      .NUM_PORTS  (NUM_PORTS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .CHANNEL    (0)
  ) u_arbiter (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_arb_cfg_i       (arb_cfg),
      .ingress_arb_new_i    (ingress_new),
      .arb_ingress_grant_o  (arb_ingress_grant_o),
      .ingress_arb_hdr_i    ('0),
      .ingress_arb_data_i   ('0),
      .ingress_arb_mask_i   ('0),
      .arb_sub_insert_o     (arb_sub_insert),
      .arb_sub_wdata_o      (arb_sub_wdata),
      .arb_sub_wmask_o      (arb_sub_wmask),
      .sub_arb_release_i    (sub_arb_release_i),
      .sub_arb_wr_block_i   (sub_arb_wr_block_i),
      .sub_arb_failed_i     ('0),
      .arb_rsp_cpl_valid_o  (arb_rsp_cpl_valid),
      .arb_rsp_cpl_o        (arb_rsp_cpl),
      .rsp_arb_cpl_release_i(rsp_arb_cpl_release_i)
  );

  mch_arbiter_age_props #(
      .NUM_HOSTS  (NUM_HOSTS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .SLOTS_USED (SLOTS_USED),
      .AGE_BOUND  (AGE_BOUND)
  ) u_props (
      .clk                  (clk),
      .rst_n                (rst_n),
      .watched_slot_i       (SLOT_W'(watched_slot_i)),
      .regs_arb_cfg_i       (arb_cfg),
      .ingress_arb_new_i    (ingress_new),
      .arb_ingress_grant_o  (arb_ingress_grant_o),
      .sub_arb_release_i    (sub_arb_release_i),
      .sub_arb_wr_block_i   (sub_arb_wr_block_i),
      .arb_rsp_cpl_valid_o  (arb_rsp_cpl_valid),
      .rsp_arb_cpl_release_i(rsp_arb_cpl_release_i),
      .entry_valid_q        (u_arbiter.entry_valid_q),
      .order_valid_q        (u_arbiter.u_age_matrix.valid_q),
      .entry_host_q         (u_arbiter.entry_host_q),
      .entry_subch_q        (u_arbiter.entry_subch_q),
      .entry_write_q        (u_arbiter.entry_write_q),
      .entry_age_left_q     (u_arbiter.entry_age_left_q),
      .entry_older          (u_arbiter.entry_older),
      .entry_same_host      (u_arbiter.entry_same_host),
      .queue_free_q         (u_arbiter.queue_free_q),
      .host_held_q          (u_arbiter.host_held_q),
      .pool_free_q          (u_arbiter.pool_free_q),
      .release_q            (u_arbiter.release_q),
      .completion_release_q (u_arbiter.completion_release_q),
      .sent_q               (u_arbiter.sent_q),
      .sent_valid_q         (u_arbiter.sent_valid_q),
      .sent_write_q         (u_arbiter.sent_write_q),
      .last_valid_q         (u_arbiter.u_select.last_valid_q),
      .last_host_q          (u_arbiter.u_select.last_host_q),
      .last_subch_q         (u_arbiter.u_select.last_subch_q),
      .last_write_q         (u_arbiter.u_select.last_write_q),
      .deficit_q            (u_arbiter.u_select.deficit_q),
      .read_valid_q         (u_arbiter.read_valid_q),
      .read_write_q         (u_arbiter.read_write_q),
      .insert_valid_q       (u_arbiter.insert_valid_q),
      .insert_write_q       (u_arbiter.insert_write_q)
  );

endmodule
