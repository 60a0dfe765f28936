// PHY guard unit testbench top with flat ports for cocotb
module tb_phy_guard
  import mch_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic [$bits(mch_timing_cfg_t)-1:0] regs_guard_timing_i,
    input  logic                                regs_guard_retime_i,
    input  logic [                         1:0] lane_valid_i,
    input  logic [                         3:0] lane_slot_i,
    input  logic [                         7:0] lane_cmd_i,
    output logic                                guard_seq_clear_o,
    output logic                                guard_seq_settle_o,
    output logic [                   NCK_W-1:0] guard_seq_act_gap_o
);

  mch_timing_cfg_t              timing;
  mch_sched_cmd_t  [       1:0] lanes;

  assign timing = regs_guard_timing_i;

  always_comb begin
    lanes = '0;
    for (int i = 0; i < 2; i++) begin
      lanes[i].valid   = lane_valid_i[i];
      lanes[i].slot    = lane_slot_i[2*i+:2];
      lanes[i].cmd.cmd = mch_cmd_e'(lane_cmd_i[4*i+:4]);
    end
  end

  mch_phy_guard u_guard (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_guard_timing_i(timing),
      .regs_guard_retime_i(regs_guard_retime_i),
      .seq_guard_cmd_i    (lanes),
      .guard_seq_clear_o  (guard_seq_clear_o),
      .guard_seq_settle_o (guard_seq_settle_o),
      .guard_seq_act_gap_o(guard_seq_act_gap_o)
  );

endmodule
