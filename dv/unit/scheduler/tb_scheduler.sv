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
    output logic [           2*$bits(mch_sched_cmd_t)-1:0] sched_phy_cmd_o,
    input  logic                                           engine_i,
    input  logic [               $bits(mch_raa_cfg_t)-1:0] regs_ref_raa_i,
    input  logic                                           regs_ref_rh_enable_i,
    input  logic [                   $bits(mch_rfm_t)-1:0] rh_ref_rfm_req_i,
    output logic [                   $bits(mch_rfm_t)-1:0] ref_rh_rfm_o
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
  // Refresh engine behind the scheduler, with refresh off. The ACTs reach it
  // two cycles after they are placed, as through the PHY, and the test asks
  // for tracker RFMs itself.
  mch_ref_req_t                     engine_req;
  logic             [NUM_BANKS-1:0] engine_block;
  mch_act_report_t                  act_d1_q;
  mch_act_report_t                  act_d2_q;
  mch_rh_cfg_t                      rh_cfg;
  mch_rfm_t                         engine_rfm;
  mch_refresh_cfg_t                 refresh_off;

  assign refresh_off = '{enable: 1'b0, same_bank: 1'b0, debt_limit: DEBT_W'(MAX_REFRESH_DEBT)};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_d1_q <= '0;
      act_d2_q <= '0;
    end else begin
      act_d1_q <= '{
          scrub: 1'b0,
          valid: phy_cmd[1].valid && (phy_cmd[1].cmd.cmd == CMD_ACT),
          replayed: 1'b0,
          bg: phy_cmd[1].cmd.bg,
          bank: phy_cmd[1].cmd.bank,
          row: phy_cmd[1].cmd.row,
          host: phy_cmd[1].host
      };
      act_d2_q <= act_d1_q;
    end
  end

  assign rh_cfg = '{
          enable: regs_ref_rh_enable_i,
          rfm_all_bank: 1'b0,
          limit: '0,
          clear_period: '0
      };

  mch_refresh u_refresh (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_ref_cfg_i       (refresh_off),
      .regs_ref_timing_i    (timing),
      .regs_ref_rh_i        (rh_cfg),
      .regs_ref_raa_i       (regs_ref_raa_i),
      .tick_ref_refresh_i   (1'b0),
      .phy_ref_init_done_i  (phy_sched_init_done_i),
      .phy_ref_failed_i     (1'b0),
      .phy_ref_act_i        (act_d2_q),
      .queue_ref_idle_i     (1'b0),
      .sched_ref_done_i     (sched_ref_done_o),
      .rh_ref_rfm_req_i     (rh_ref_rfm_req_i),
      .ref_sched_req_o      (engine_req),
      .ref_sched_act_block_o(engine_block),
      .ref_rh_rfm_o         (engine_rfm),
      .ref_regs_debt_o      (),
      .ref_regs_lost_o      ()
  );

  assign ref_rh_rfm_o = engine_rfm;
  assign ref_req = engine_i ? engine_req : mch_ref_req_t'(ref_sched_req_i);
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
      .ref_sched_act_block_i    (ref_sched_act_block_i | (engine_i ? engine_block : '0)),
      .sched_queue_issue_o      (issue),
      .sched_phy_cmd_o          (phy_cmd)
  );

endmodule
