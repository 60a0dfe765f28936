// Read path of one subchannel: syndromes, chipkill decoder and read return buffer
module mch_read_path
  import mch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input mch_failed_chip_t regs_rdp_failed_chip_i,
    input mch_rd_half_t     phy_rdp_half_i,
    input mch_ret_replay_t  phy_rdp_replay_i,
    input mch_retire_t      phy_rdp_retire_i,
    input mch_ret_alloc_t   queue_rdp_ret_alloc_i,

    // Failed subchannel
    input  logic              queue_rdp_failed_i,
    input  logic              queue_rdp_poison_valid_i,
    input  logic [HOST_W-1:0] queue_rdp_poison_host_i,
    input  logic [ TAG_W-1:0] queue_rdp_poison_tag_i,
    output logic              rdp_queue_poison_ready_o,

    input  mch_fwd_req_t  queue_rdp_fwd_req_i,
    output logic          rdp_queue_fwd_ready_o,
    output mch_fwd_done_t rdp_queue_fwd_done_o,

    output logic [RET_SLOTS-1:0] rdp_sched_ret_free_o,

    output mch_merge_line_t rdp_wrp_merge_line_o,
    input  logic            wrp_rdp_merge_ready_i,
    output mch_wbuf_idx_t   rdp_wrp_fwd_rd_o,
    input  logic            wrp_rdp_fwd_rd_ready_i,
    input  mch_fwd_line_t   wrp_rdp_fwd_line_i,

    output logic                  rdp_rsp_valid_o,
    output mch_rsp_t              rdp_rsp_o,
    output logic     [LINE_W-1:0] rdp_rsp_line_o,
    input  logic                  rsp_rdp_ready_i,

    output logic       rdp_scrub_result_valid_o,
    output logic       rdp_scrub_result_corrected_o,
    output mch_event_t rdp_log_event_o
);

  mch_rd_half_t       syn_dec_half;
  mch_half_syndrome_t syn_dec_syndrome;
  mch_failed_chip_t   syn_dec_failed_chip;
  mch_dec_half_t      dec_ret_half;

  mch_rs_syndrome u_rs_syndrome (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_syn_failed_chip_i(regs_rdp_failed_chip_i),
      .phy_syn_half_i        (phy_rdp_half_i),
      .syn_dec_half_o        (syn_dec_half),
      .syn_dec_syndrome_o    (syn_dec_syndrome),
      .syn_dec_failed_chip_o (syn_dec_failed_chip)
  );

  mch_rs_decoder u_rs_decoder (
      .clk                  (clk),
      .rst_n                (rst_n),
      .syn_dec_half_i       (syn_dec_half),
      .syn_dec_syndrome_i   (syn_dec_syndrome),
      .syn_dec_failed_chip_i(syn_dec_failed_chip),
      .dec_ret_half_o       (dec_ret_half)
  );

  mch_read_return u_read_return (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .phy_ret_replay_i            (phy_rdp_replay_i),
      .dec_ret_half_i              (dec_ret_half),
      .phy_ret_retire_i            (phy_rdp_retire_i),
      .queue_ret_alloc_i           (queue_rdp_ret_alloc_i),
      .queue_ret_failed_i          (queue_rdp_failed_i),
      .queue_ret_poison_valid_i    (queue_rdp_poison_valid_i),
      .queue_ret_poison_host_i     (queue_rdp_poison_host_i),
      .queue_ret_poison_tag_i      (queue_rdp_poison_tag_i),
      .ret_queue_poison_ready_o    (rdp_queue_poison_ready_o),
      .queue_ret_fwd_req_i         (queue_rdp_fwd_req_i),
      .ret_queue_fwd_ready_o       (rdp_queue_fwd_ready_o),
      .ret_queue_fwd_done_o        (rdp_queue_fwd_done_o),
      .ret_wrp_fwd_rd_o            (rdp_wrp_fwd_rd_o),
      .wrp_ret_fwd_rd_ready_i      (wrp_rdp_fwd_rd_ready_i),
      .wrp_ret_fwd_line_i          (wrp_rdp_fwd_line_i),
      .ret_sched_free_o            (rdp_sched_ret_free_o),
      .ret_wrp_merge_line_o        (rdp_wrp_merge_line_o),
      .wrp_ret_merge_ready_i       (wrp_rdp_merge_ready_i),
      .ret_rsp_valid_o             (rdp_rsp_valid_o),
      .ret_rsp_o                   (rdp_rsp_o),
      .ret_rsp_line_o              (rdp_rsp_line_o),
      .rsp_ret_ready_i             (rsp_rdp_ready_i),
      .ret_scrub_result_valid_o    (rdp_scrub_result_valid_o),
      .ret_scrub_result_corrected_o(rdp_scrub_result_corrected_o),
      .ret_log_event_o             (rdp_log_event_o)
  );

endmodule
