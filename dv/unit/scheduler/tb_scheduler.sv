// Scheduler unit testbench top with flat ports for cocotb
module tb_scheduler
  import mch_pkg::*;
#(
    parameter int QUEUE_DEPTH = 32
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic [            $bits(mch_timing_cfg_t)-1:0] regs_sched_timing_i,
    input  logic [             $bits(mch_sched_cfg_t)-1:0] regs_sched_cfg_i,
    input  logic                                           phy_sched_init_done_i,
    input  logic                                           phy_sched_stall_i,
    input  logic [QUEUE_DEPTH*$bits(mch_sched_cand_t)-1:0] queue_sched_rd_cand_i,
    input  logic [            QUEUE_DEPTH*QUEUE_DEPTH-1:0] queue_sched_rd_older_i,
    input  logic [QUEUE_DEPTH*$bits(mch_sched_cand_t)-1:0] queue_sched_wr_cand_i,
    input  logic [QUEUE_DEPTH*$bits(mch_sched_cand_t)-1:0] queue_sched_mrd_cand_i,
    input  logic [            QUEUE_DEPTH*QUEUE_DEPTH-1:0] queue_sched_wr_older_i,
    input  logic [                               QIDX_W:0] queue_sched_rd_count_i,
    input  logic [                               QIDX_W:0] queue_sched_wr_count_i,
    input  logic [                          RET_SLOTS-1:0] rdp_sched_ret_free_i,
    input  logic [               $bits(mch_ref_req_t)-1:0] ref_sched_req_i,
    output logic                                           sched_ref_done_o,
    input  logic [              $bits(mch_hot_rows_t)-1:0] rh_sched_hot_i,
    input  logic                                           rh_sched_hot_full_i,
    input  logic [                          NUM_BANKS-1:0] ref_sched_act_block_i,
    output logic [             $bits(mch_col_issue_t)-1:0] sched_queue_issue_o,
    output logic [           2*$bits(mch_sched_cmd_t)-1:0] sched_phy_cmd_o
);

  mch_timing_cfg_t                                    timing;
  mch_sched_cfg_t                                     sched_cfg;
  mch_sched_cand_t [QUEUE_DEPTH-1:0]                  rd_cand;
  mch_sched_cand_t [QUEUE_DEPTH-1:0]                  wr_cand;
  mch_sched_cand_t [QUEUE_DEPTH-1:0]                  mrd_cand;
  logic            [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] rd_older;
  logic            [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] wr_older;
  logic            [QUEUE_DEPTH-1:0][  NUM_BANKS-1:0] rd_bank_sel;
  logic            [QUEUE_DEPTH-1:0][  NUM_BANKS-1:0] wr_bank_sel;
  mch_ref_req_t                                       ref_req;
  mch_hot_rows_t                                      hot_rows;
  mch_col_issue_t                                     issue;
  mch_sched_cmd_t  [            1:0]                  phy_cmd;

  assign timing = regs_sched_timing_i;
  assign sched_cfg = regs_sched_cfg_i;
  assign rd_cand = queue_sched_rd_cand_i;
  assign wr_cand = queue_sched_wr_cand_i;
  assign mrd_cand = queue_sched_mrd_cand_i;
  assign rd_older = queue_sched_rd_older_i;
  assign wr_older = queue_sched_wr_older_i;
  assign ref_req = ref_sched_req_i;
  assign hot_rows = rh_sched_hot_i;
  assign sched_queue_issue_o = issue;
  assign sched_phy_cmd_o = phy_cmd;

  // The queues register the one-hot bank at insert, and an entry's address
  // here is held from insert to release, so decoding it here is the same
  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_bank_sel
    assign rd_bank_sel[i] = NUM_BANKS'(1) << {rd_cand[i].dram.bg, rd_cand[i].dram.bank};
    assign wr_bank_sel[i] = NUM_BANKS'(1) << {wr_cand[i].dram.bg, wr_cand[i].dram.bank};
  end

  mch_scheduler #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_scheduler (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_sched_timing_i      (timing),
      .regs_sched_cfg_i         (sched_cfg),
      .phy_sched_init_done_i    (phy_sched_init_done_i),
      .phy_sched_hold_i         (1'b0),
      .phy_sched_stall_i        (phy_sched_stall_i),
      .queue_sched_rd_cand_i    (rd_cand),
      .queue_sched_rd_older_i   (rd_older),
      .queue_sched_wr_cand_i    (wr_cand),
      .queue_sched_mrd_cand_i   (mrd_cand),
      .queue_sched_wr_older_i   (wr_older),
      .queue_sched_rd_bank_sel_i(rd_bank_sel),
      .queue_sched_wr_bank_sel_i(wr_bank_sel),
      .queue_sched_rd_count_i   (queue_sched_rd_count_i),
      .queue_sched_wr_count_i   (queue_sched_wr_count_i),
      .rdp_sched_ret_free_i     (rdp_sched_ret_free_i),
      .ref_sched_req_i          (ref_req),
      .sched_ref_done_o         (sched_ref_done_o),
      .rh_sched_hot_i           (hot_rows),
      .rh_sched_hot_full_i      (rh_sched_hot_full_i),
      .ref_sched_act_block_i    (ref_sched_act_block_i),
      .sched_queue_issue_o      (issue),
      .sched_phy_cmd_o          (phy_cmd)
  );

endmodule
