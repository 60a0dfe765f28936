// Host arbiter at proof size with its age-bound properties
module mch_host_arbiter_formal
  import mch_pkg::*;
#(
    parameter  int NUM_HOSTS   = 2,
    parameter  int QUEUE_DEPTH = 4,
    parameter  int SLOTS       = 4,
    parameter  int SETTING_W   = 2,
    localparam int SLOT_USED_W = $clog2(SLOTS),
    localparam int HOST_INDEX_W = (NUM_HOSTS > 1) ? $clog2(NUM_HOSTS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Settings, taken while reset is low
    input logic [NUM_HOSTS-1:0][SETTING_W-1:0] regs_quantum_i,
    input logic [NUM_HOSTS-1:0][SETTING_W-1:0] regs_cap_rd_i,
    input logic [NUM_HOSTS-1:0][SETTING_W-1:0] regs_cap_wr_i,
    input logic [SETTING_W-1:0]                regs_age_limit_i,

    input logic                    ingress_new_valid_i,
    input logic [ SLOT_USED_W-1:0] ingress_new_slot_i,
    input logic [HOST_INDEX_W-1:0] ingress_new_host_i,
    input logic                    ingress_new_subch_i,
    input logic                    ingress_new_write_i,
    input logic                    watch_i,

    input mch_release_t [SUBCH_PER_CHANNEL-1:0] sub_arb_release_i,
    input logic         [SUBCH_PER_CHANNEL-1:0] sub_arb_wr_block_i,
    input logic         [SUBCH_PER_CHANNEL-1:0] sub_arb_block_i,
    input logic                                 rsp_arb_cpl_release_i
);

  localparam int NUM_PORTS = 1;
  localparam logic [SETTING_W-1:0] CAP_MIN = SETTING_W'(2);

  // Settings hold still between resets. The caps arrive as the register file
  // stores them, where a written 0 or 1 becomes 2.
  logic [NUM_HOSTS-1:0][SETTING_W-1:0] quantum_q;
  logic [NUM_HOSTS-1:0][SETTING_W-1:0] cap_rd_q;
  logic [NUM_HOSTS-1:0][SETTING_W-1:0] cap_wr_q;
  logic [SETTING_W-1:0]                age_limit_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quantum_q   <= regs_quantum_i;
      age_limit_q <= regs_age_limit_i;
      for (int h = 0; h < NUM_HOSTS; h++) begin
        cap_rd_q[h] <= (regs_cap_rd_i[h] < CAP_MIN) ? CAP_MIN : regs_cap_rd_i[h];
        cap_wr_q[h] <= (regs_cap_wr_i[h] < CAP_MIN) ? CAP_MIN : regs_cap_wr_i[h];
      end
    end
  end

  mch_arb_cfg_t     arb_cfg;
  mch_ingress_new_t ingress_new;

  always_comb begin
    arb_cfg = '0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      arb_cfg.quantum[h] = 8'(quantum_q[h]);
      arb_cfg.cap_rd[h]  = CREDIT_W'(cap_rd_q[h]);
      arb_cfg.cap_wr[h]  = CREDIT_W'(cap_wr_q[h]);
    end
    arb_cfg.age_limit    = AGE_W'(age_limit_q);

    ingress_new          = '0;
    ingress_new.valid    = ingress_new_valid_i;
    ingress_new.slot     = SLOT_W'(ingress_new_slot_i);
    ingress_new.host     = HOST_W'(ingress_new_host_i);
    ingress_new.subch    = ingress_new_subch_i;
    ingress_new.is_write = ingress_new_write_i;
  end

  // Headers and lines do not steer the arbiter
  mch_slot_sel_t                       arb_ingress_grant;
  mch_insert_t [SUBCH_PER_CHANNEL-1:0] arb_sub_insert;
  logic        [           LINE_W-1:0] arb_sub_wdata;
  logic        [           MASK_W-1:0] arb_sub_wmask;
  logic                                arb_rsp_cpl_valid;
  mch_rsp_t                            arb_rsp_cpl;

  mch_host_arbiter #(
      .NUM_HOSTS  (NUM_HOSTS),
      .NUM_PORTS  (NUM_PORTS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .CHANNEL    (0),
      .SLOTS      (SLOTS)
  ) u_arbiter (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_arb_cfg_i       (arb_cfg),
      .ingress_arb_new_i    (ingress_new),
      .arb_ingress_grant_o  (arb_ingress_grant),
      .ingress_arb_hdr_i    ('0),
      .ingress_arb_data_i   ('0),
      .ingress_arb_mask_i   ('0),
      .arb_sub_insert_o     (arb_sub_insert),
      .arb_sub_wdata_o      (arb_sub_wdata),
      .arb_sub_wmask_o      (arb_sub_wmask),
      .sub_arb_release_i    (sub_arb_release_i),
      .sub_arb_wr_block_i   (sub_arb_wr_block_i),
      .sub_arb_block_i      (sub_arb_block_i),
      .sub_arb_failed_i     ('0),
      .arb_rsp_cpl_valid_o  (arb_rsp_cpl_valid),
      .arb_rsp_cpl_o        (arb_rsp_cpl),
      .rsp_arb_cpl_release_i(rsp_arb_cpl_release_i)
  );

  mch_arbiter_age_props #(
      .NUM_HOSTS  (NUM_HOSTS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .SLOTS      (SLOTS),
      .SETTING_W  (SETTING_W)
  ) u_props (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cap_rd_i             (cap_rd_q),
      .cap_wr_i             (cap_wr_q),
      .age_limit_i          (age_limit_q),
      .new_valid_i          (ingress_new_valid_i),
      .new_slot_i           (ingress_new_slot_i),
      .new_host_i           (ingress_new_host_i),
      .new_subch_i          (ingress_new_subch_i),
      .new_write_i          (ingress_new_write_i),
      .watch_i              (watch_i),
      .grant_i              (arb_ingress_grant),
      .sub_arb_release_i    (sub_arb_release_i),
      .sub_arb_wr_block_i   (sub_arb_wr_block_i),
      .sub_arb_block_i      (sub_arb_block_i),
      .rsp_arb_cpl_release_i(rsp_arb_cpl_release_i),
      .queue_free_q         (u_arbiter.queue_free_q),
      .held_q               (u_arbiter.held_q),
      .pool_free_q          (u_arbiter.pool_free_q),
      .head_q               (u_arbiter.head_q),
      .second_q             (u_arbiter.second_q),
      .tail_q               (u_arbiter.tail_q),
      .count_q              (u_arbiter.count_q),
      .next_q               (u_arbiter.next_q),
      .slot_write_q         (u_arbiter.write_q),
      .age_left_q           (u_arbiter.age_left_q),
      .grant_valid_q        (u_arbiter.grant_valid_q),
      .grant_group_q        (u_arbiter.grant_group_q),
      .grant_entry_q        (u_arbiter.grant_entry_q),
      .grant_write_q        (u_arbiter.grant_write_q),
      .grant_onehot_q       (u_arbiter.u_select.grant_onehot_q),
      .aged_last_q          (u_arbiter.u_select.aged_last_q)
  );

endmodule
