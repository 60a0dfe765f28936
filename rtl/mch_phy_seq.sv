// PHY sequencer of one subchannel. The scheduler's two commands, or after a
// parity alert those of the recovery, are registered into the four DFI slots,
// and every RD and WR starts a record in the read aligner and the write
// launcher, which work in DRAM clocks counted from the free-running cycle
// counter below. Every command of normal traffic stays in the replay window
// until it retires, and a read beat that is missing or unexpected starts a
// recovery as an alert does. Until the init table has been played the slots
// carry only the table's commands.
module mch_phy_seq
  import mch_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  mch_timing_cfg_t                       regs_phy_timing_i,
    input  logic                                  regs_phy_retime_i,
    input  logic            [                7:0] regs_phy_replay_window_i,
    input  logic            [  RETRY_LIMIT_W-1:0] regs_phy_retry_limit_i,
    input  logic            [  READ_MARGIN_W-1:0] regs_phy_read_margin_i,
    input  logic                                  regs_phy_init_start_i,
    input  logic            [       INIT_IDX_W:0] regs_phy_init_length_i,
    output logic            [     INIT_IDX_W-1:0] phy_regs_init_index_o,
    input  mch_init_entry_t                       regs_phy_init_entry_i,
    input  mch_sched_cmd_t  [                1:0] sched_phy_cmd_i,
    input  logic                                  sched_phy_act_scrub_i,
    output logic                                  phy_sched_hold_o,
    output logic                                  phy_sched_stall_o,
    output logic                                  phy_sched_settle_o,
    input  mch_wr_burst_t                         wrp_phy_burst_i,
    output mch_wbuf_idx_t                         phy_wrp_replay_o,
    output mch_rd_half_t                          phy_rdp_half_o,
    output mch_ret_replay_t                       phy_rdp_replay_o,
    output mch_retire_t                           phy_retire_o,
    output logic                                  phy_init_done_o,
    output logic                                  phy_error_o,
    output mch_act_report_t                       phy_act_o,
    output logic                                  phy_sub_failed_o,
    output logic                                  phy_regs_alert_o,
    output mch_event_t                            phy_log_event_o,
    output mch_dfi_slots_t                        seq_dfi_cmd_o,
    output mch_dfi_beats_t                        seq_dfi_wrdata_o,
    output logic            [BEATS_PER_CYCLE-1:0] seq_dfi_wrdata_en_o,
    input  mch_dfi_beats_t                        dfi_seq_rddata_i,
    input  logic            [BEATS_PER_CYCLE-1:0] dfi_seq_rddata_valid_i,
    input  logic                                  dfi_seq_alert_n_i,
    input  logic                                  dfi_seq_init_complete_i
);

  // Records live at most t_cl or t_cwl plus a few cycles, and every window
  // entry is placed again within a recovery, far below the wrap
  localparam int TIME_W = 9;
  // Window entries that may retire in one cycle. Due entries beyond these
  // wait for the next cycle, later than the retirement rule gives.
  localparam int RETIRE_LANES = 4;

  logic            [         TIME_W-1:0]             now_q;
  logic                                              alert_n_q;
  mch_dfi_slots_t                                    slots_q;
  logic                                              error_q;
  logic            [      RET_SLOTS-1:0]             whole_q;
  logic            [      NUM_BANKS-1:0][ ROW_W-1:0] open_row_q;
  logic                                              beat_error_q;
  mch_dram_addr_t                                    beat_dram_q;
  mch_act_report_t                                   act_q;

  mch_dfi_cmd_t                                      init_seq_cmd;
  logic                                              init_seq_done;
  logic                                              init_seq_reset_guard;
  logic            [BEATS_PER_CYCLE-1:0]             rddata_valid;
  mch_sched_cmd_t  [                1:0]             placed;
  mch_sched_cmd_t  [                1:0]             lanes;
  logic            [                1:0]             window_push;
  logic            [                1:0][HOST_W-1:0] window_host;
  mch_dfi_slots_t                                    slots_next;
  mch_act_report_t                                   act_next;

  logic                                              read_issue;
  logic                                              write_issue;
  logic            [     SLOT_IDX_W-1:0]             column_slot;
  logic            [      RET_IDX_W-1:0]             column_ret_slot;
  logic            [         QIDX_W-1:0]             column_index;
  mch_dram_addr_t                                    column_dram;

  logic                                              launch_seq_overflow;
  logic                                              launch_seq_orphan;
  logic                                              launch_seq_late;
  logic                                              launch_seq_collision;
  logic                                              align_seq_overflow;
  logic                                              align_seq_unexpected;
  logic                                              align_seq_drop;
  mch_dram_addr_t                                    align_seq_head_dram;
  logic            [      RET_IDX_W-1:0]             align_seq_drop_slot;
  logic                                              align_seq_whole;
  logic            [      RET_SLOTS-1:0]             lost_q;
  logic                                              beat_unexpected_q;
  logic                                              unexpected_stop_q;
  logic                                              align_seq_idle;
  logic                                              window_seq_overflow;
  logic                                              recovery_seq_phy_error;

  mch_sched_cmd_t  [                1:0]             window_replay_cmd;
  logic            [                1:0][HOST_W-1:0] window_replay_host;
  logic                                              window_replay_due;
  logic                                              window_replay_pair;
  logic                                              window_replay_done;
  logic            [   RETIRE_LANES-1:0]             window_head_valid;
  mch_dfi_cmd_t    [   RETIRE_LANES-1:0]             window_head_cmd;
  logic            [   RETIRE_LANES-1:0][HOST_W-1:0] window_head_host;
  mch_dfi_cmd_t                                      window_oldest_cmd;
  logic                                              window_column_retired;
  logic            [                1:0]             window_replay_close;
  logic                                              recovery_window_close;
  logic                                              guard_seq_clear;
  logic                                              guard_seq_settle;
  logic            [                6:0]             window_recovery_count;
  logic            [$clog2(RETIRE_LANES+1)-1:0]      window_recovery_retired;
  logic            [          NCK_W-1:0]             guard_seq_act_gap;
  logic            [      NUM_BANKS-1:0]             head_seq_open;
  logic            [      NUM_BANKS-1:0][ ROW_W-1:0] head_seq_row;
  logic            [      NUM_BANKS-1:0][HOST_W-1:0] head_seq_host;

  logic                                              recovery_seq_active;
  mch_sched_cmd_t  [                1:0]             recovery_seq_cmd;
  logic            [                1:0]             recovery_window_push;
  logic            [                1:0][HOST_W-1:0] recovery_seq_host;
  logic                                              recovery_window_stop;
  logic                                              recovery_window_rewind;
  logic            [                1:0]             recovery_window_take;
  logic                                              recovery_seq_failed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + TIME_W'(1);
    end
  end

  // Alert input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alert_n_q <= 1'b1;
    end else begin
      alert_n_q <= dfi_seq_alert_n_i;
    end
  end

  // Init table
  mch_phy_init u_init (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .dfi_init_complete_i   (dfi_seq_init_complete_i),
      .seq_init_alert_n_i    (alert_n_q),
      .regs_init_window_i    (regs_phy_replay_window_i),
      .regs_init_start_i     (regs_phy_init_start_i),
      .regs_init_length_i    (regs_phy_init_length_i),
      .init_regs_index_o     (phy_regs_init_index_o),
      .regs_init_entry_i     (regs_phy_init_entry_i),
      .init_seq_cmd_o        (init_seq_cmd),
      .init_seq_done_o       (init_seq_done),
      .init_seq_reset_guard_o(init_seq_reset_guard)
  );

  // Retirement stops on the raw alert already. A retirement popped in cycle A
  // would otherwise leave the window in A + 1, after the alert was low. An
  // unexpected beat may have landed in any RD's half, so it stops retirement
  // until the recovery has precharged. The aligner flags it in cycle E, and
  // the unregistered flag stops the pops of E, which would retire in E + 1.
  // Beats count only from init done until the subchannel fails.
  logic beats_checked;
  logic unexpected_beat;
  logic window_stop;

  assign beats_checked = init_seq_done && !recovery_seq_failed;
  assign unexpected_beat = align_seq_unexpected && beats_checked;
  assign window_stop = recovery_window_stop || !dfi_seq_alert_n_i || unexpected_beat
                       || beat_unexpected_q || unexpected_stop_q;

  // Scheduler commands count only after init, recovery commands replace them
  always_comb begin
    placed = sched_phy_cmd_i;
    for (int i = 0; i < 2; i++) begin
      placed[i].valid = sched_phy_cmd_i[i].valid && init_seq_done && !recovery_seq_active;
    end
  end

  assign lanes = recovery_seq_active ? recovery_seq_cmd : placed;
  assign window_push = recovery_seq_active ? recovery_window_push
                                           : {placed[1].valid, placed[0].valid};
  assign window_host = recovery_seq_active ? recovery_seq_host : {placed[1].host, placed[0].host};

  // Slot formatting. The second slot of a two-slot command is left as NOP.
  always_comb begin
    slots_next = '0;
    if (!init_seq_done) begin
      slots_next[0] = init_seq_cmd;
    end else begin
      for (int i = 0; i < 2; i++) begin
        if (lanes[i].valid) begin
          slots_next[lanes[i].slot] = lanes[i].cmd;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_q <= '0;
    end else begin
      slots_q <= slots_next;
    end
  end

  // Column command of the cycle
  always_comb begin
    read_issue      = 1'b0;
    write_issue     = 1'b0;
    column_slot     = '0;
    column_ret_slot = '0;
    column_index    = '0;
    for (int i = 1; i >= 0; i--) begin
      if (lanes[i].valid && (lanes[i].cmd.cmd inside {CMD_RD, CMD_WR})) begin
        read_issue      = (lanes[i].cmd.cmd == CMD_RD);
        write_issue     = (lanes[i].cmd.cmd == CMD_WR);
        column_slot     = lanes[i].slot;
        column_ret_slot = lanes[i].ret_slot;
        column_index    = lanes[i].index;
      end
    end
  end

  // Rows open in the DRAM, for the address of a RD
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_row_q <= '0;
    end else begin
      for (int i = 0; i < 2; i++) begin
        if (lanes[i].valid && (lanes[i].cmd.cmd == CMD_ACT)) begin
          open_row_q[{lanes[i].cmd.bg, lanes[i].cmd.bank}] <= lanes[i].cmd.row;
        end
      end
    end
  end

  always_comb begin
    column_dram = '0;
    for (int i = 1; i >= 0; i--) begin
      if (lanes[i].valid && (lanes[i].cmd.cmd == CMD_RD)) begin
        column_dram = '{
            bg: lanes[i].cmd.bg,
            bank: lanes[i].cmd.bank,
            row: open_row_q[{lanes[i].cmd.bg, lanes[i].cmd.bank}],
            col: lanes[i].cmd.col
        };
      end
    end
  end

  // A replayed column command reads its line or clears its slot as an issue would
  assign phy_wrp_replay_o = '{valid: recovery_seq_active && write_issue, index: column_index};
  assign phy_rdp_replay_o = '{valid: recovery_seq_active && read_issue, ret_slot: column_ret_slot};

  mch_phy_wr_launch #(
      .TIME_W(TIME_W)
  ) u_wr_launch (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_launch_t_cwl_i   (regs_phy_timing_i.t_cwl),
      .seq_launch_now_i      (now_q),
      .seq_launch_issue_i    (write_issue),
      .seq_launch_slot_i     (column_slot),
      .wrp_launch_burst_i    (wrp_phy_burst_i),
      .launch_dfi_wrdata_o   (seq_dfi_wrdata_o),
      .launch_dfi_wrdata_en_o(seq_dfi_wrdata_en_o),
      .launch_seq_overflow_o (launch_seq_overflow),
      .launch_seq_orphan_o   (launch_seq_orphan),
      .launch_seq_late_o     (launch_seq_late),
      .launch_seq_collision_o(launch_seq_collision)
  );

  // Beats in the first 128 cycles after reset belong to RDs driven before
  // it, so they are dropped here rather than flagged as unexpected
  assign rddata_valid = init_seq_reset_guard ? '0 : dfi_seq_rddata_valid_i;

  mch_phy_rd_align #(
      .TIME_W(TIME_W)
  ) u_rd_align (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_align_t_cl_i       (regs_phy_timing_i.t_cl),
      .seq_align_now_i         (now_q),
      .seq_align_issue_i       (read_issue),
      .seq_align_slot_i        (column_slot),
      .seq_align_ret_slot_i    (column_ret_slot),
      .seq_align_dram_i        (column_dram),
      .dfi_align_rddata_i      (dfi_seq_rddata_i),
      .dfi_align_rddata_valid_i(rddata_valid),
      .align_rdp_half_o        (phy_rdp_half_o),
      .align_seq_overflow_o    (align_seq_overflow),
      .align_seq_unexpected_o  (align_seq_unexpected),
      .align_seq_drop_o        (align_seq_drop),
      .align_seq_drop_slot_o   (align_seq_drop_slot),
      .align_seq_whole_o       (align_seq_whole),
      .align_seq_head_dram_o   (align_seq_head_dram),
      .align_seq_idle_o        (align_seq_idle)
  );

  // Beat errors, registered like the alert input
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_error_q      <= 1'b0;
      beat_unexpected_q <= 1'b0;
    end else begin
      beat_error_q      <= align_seq_drop || align_seq_unexpected;
      beat_unexpected_q <= unexpected_beat;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unexpected_stop_q <= 1'b0;
    end else if (recovery_window_rewind || recovery_seq_failed) begin
      unexpected_stop_q <= 1'b0;
    end else if (beat_unexpected_q) begin
      unexpected_stop_q <= 1'b1;
    end
  end

  // A RD that lost beats keeps its place until it is driven again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q <= '0;
    end else begin
      for (int s = 0; s < RET_SLOTS; s++) begin
        if (read_issue && (column_ret_slot == RET_IDX_W'(s))) begin
          lost_q[s] <= 1'b0;
        end else if (align_seq_drop && (align_seq_drop_slot == RET_IDX_W'(s))) begin
          lost_q[s] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (align_seq_drop || align_seq_unexpected) begin
      beat_dram_q <= align_seq_head_dram;
    end
  end

  // Whole bursts, cleared again when their RD is driven once more. The
  // window sees a burst whole in the cycle in which its last half is cut,
  // so that a RD retires in the cycle after its last beat. Waiting for the
  // registered half would retire it two cycles later and move the start of
  // a replay whose alert falls in between. The window takes the slot being
  // cut, which comes from a flop, apart from the late whole flag.
  logic [RET_SLOTS-1:0] whole_now;

  always_comb begin
    whole_now = '0;
    whole_now[align_seq_drop_slot] = align_seq_whole;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      whole_q <= '0;
    end else begin
      for (int s = 0; s < RET_SLOTS; s++) begin
        if (read_issue && (column_ret_slot == RET_IDX_W'(s))) begin
          whole_q[s] <= 1'b0;
        end else if (whole_now[s]) begin
          whole_q[s] <= 1'b1;
        end
      end
    end
  end

  // A RD retires only once its burst is whole, so the read margin is not used
  logic unused_read_margin;

  assign unused_read_margin = ^regs_phy_read_margin_i;

  // Replay window, head state and guard
  mch_phy_window #(
      .TIME_W      (TIME_W),
      .RETIRE_LANES(RETIRE_LANES)
  ) u_window (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_window_cycles_i    (regs_phy_replay_window_i),
      .seq_window_cmd_i        (lanes),
      .seq_window_push_i       (window_push),
      .seq_window_host_i       (window_host),
      .seq_window_stop_i       (window_stop),
      .seq_window_rewind_i     (recovery_window_rewind),
      .seq_window_take_i       (recovery_window_take),
      .seq_window_close_i      (recovery_window_close),
      .seq_window_whole_i      (whole_q),
      .seq_window_finish_i     (align_seq_whole),
      .seq_window_finish_slot_i(align_seq_drop_slot),
      .seq_window_lost_i       (lost_q),
      .window_replay_cmd_o     (window_replay_cmd),
      .window_replay_host_o    (window_replay_host),
      .window_replay_due_o     (window_replay_due),
      .window_replay_pair_o    (window_replay_pair),
      .window_replay_done_o    (window_replay_done),
      .window_replay_close_o   (window_replay_close),
      .window_head_valid_o     (window_head_valid),
      .window_head_cmd_o       (window_head_cmd),
      .window_head_host_o      (window_head_host),
      .window_oldest_cmd_o     (window_oldest_cmd),
      .window_column_retired_o (window_column_retired),
      .window_recovery_count_o (window_recovery_count),
      .window_recovery_retired_o(window_recovery_retired),
      .window_queue_retire_o   (phy_retire_o),
      .window_sched_stall_o    (phy_sched_stall_o),
      .window_seq_overflow_o   (window_seq_overflow)
  );

  mch_phy_head #(
      .RETIRE_LANES(RETIRE_LANES)
  ) u_head (
      .clk                (clk),
      .rst_n              (rst_n),
      .window_head_valid_i(window_head_valid),
      .window_head_cmd_i  (window_head_cmd),
      .window_head_host_i (window_head_host),
      .head_seq_open_o    (head_seq_open),
      .head_seq_row_o     (head_seq_row),
      .head_seq_host_o    (head_seq_host)
  );

  mch_phy_guard u_guard (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_guard_timing_i(regs_phy_timing_i),
      .regs_guard_retime_i(regs_phy_retime_i),
      .seq_guard_cmd_i    (lanes),
      .guard_seq_clear_o  (guard_seq_clear),
      .guard_seq_settle_o (guard_seq_settle),
      .guard_seq_act_gap_o(guard_seq_act_gap)
  );

  // Alert recovery
  mch_phy_recovery #(
      .RETIRE_LANES(RETIRE_LANES)
  ) u_recovery (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .regs_recovery_retry_limit_i     (regs_phy_retry_limit_i),
      .regs_recovery_window_i          (regs_phy_replay_window_i),
      .seq_recovery_alert_n_i          (alert_n_q),
      .seq_recovery_beat_error_i       (beat_error_q),
      .seq_recovery_beat_dram_i        (beat_dram_q),
      .seq_recovery_init_done_i        (init_seq_done),
      .seq_recovery_retime_i           (regs_phy_retime_i),
      .align_recovery_idle_i           (align_seq_idle),
      .guard_recovery_clear_i          (guard_seq_clear),
      .guard_recovery_settle_i         (guard_seq_settle),
      .guard_recovery_act_gap_i        (guard_seq_act_gap),
      .window_recovery_count_i         (window_recovery_count),
      .window_recovery_retired_i       (window_recovery_retired),
      .window_recovery_replay_cmd_i    (window_replay_cmd),
      .window_recovery_replay_host_i   (window_replay_host),
      .window_recovery_replay_due_i    (window_replay_due),
      .window_recovery_replay_pair_i   (window_replay_pair),
      .window_recovery_replay_done_i   (window_replay_done),
      .window_recovery_replay_close_i  (window_replay_close),
      .window_recovery_column_retired_i(window_column_retired),
      .window_recovery_oldest_i        (window_oldest_cmd),
      .head_recovery_open_i            (head_seq_open),
      .head_recovery_row_i             (head_seq_row),
      .head_recovery_host_i            (head_seq_host),
      .recovery_seq_active_o           (recovery_seq_active),
      .recovery_seq_cmd_o              (recovery_seq_cmd),
      .recovery_window_push_o          (recovery_window_push),
      .recovery_seq_host_o             (recovery_seq_host),
      .recovery_window_stop_o          (recovery_window_stop),
      .recovery_window_rewind_o        (recovery_window_rewind),
      .recovery_window_take_o          (recovery_window_take),
      .recovery_window_close_o         (recovery_window_close),
      .recovery_sched_hold_o           (phy_sched_hold_o),
      .recovery_seq_failed_o           (recovery_seq_failed),
      .recovery_regs_alert_o           (phy_regs_alert_o),
      .recovery_phy_error_o            (recovery_seq_phy_error),
      .recovery_log_event_o            (phy_log_event_o)
  );

  // ACT report, in the cycle the ACT is driven. Placed ACTs come only in
  // lane 1, and a recovery's ACTs never count as a scrub's.
  always_comb begin
    act_next = '0;
    for (int i = 0; i < 2; i++) begin
      if (lanes[i].valid && (lanes[i].cmd.cmd == CMD_ACT)) begin
        act_next = '{
            scrub: (i == 1) && !recovery_seq_active && sched_phy_act_scrub_i,
            valid: 1'b1,
            replayed: recovery_seq_active,
            bg: lanes[i].cmd.bg,
            bank: lanes[i].cmd.bank,
            row: lanes[i].cmd.row,
            host: window_host[i]
        };
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_q <= '0;
    end else if (act_next.valid || act_q.valid) begin
      act_q <= act_next;
    end
  end

  // Sticky error status. Before init a beat error has no recovery to start
  // and is reported at once.
  logic beat_error_before_init;

  assign beat_error_before_init = beat_error_q && !init_seq_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= 1'b0;
    end else if (launch_seq_overflow || launch_seq_orphan || launch_seq_late
                 || launch_seq_collision || align_seq_overflow || window_seq_overflow
                 || recovery_seq_phy_error || beat_error_before_init) begin
      error_q <= 1'b1;
    end
  end

  assign seq_dfi_cmd_o    = slots_q;
  assign phy_init_done_o  = init_seq_done;
  assign phy_error_o      = error_q;
  assign phy_act_o        = act_q;
  assign phy_sub_failed_o = recovery_seq_failed;
  assign phy_sched_settle_o = guard_seq_settle;

endmodule
