// Commands the scheduler placed in the last two cycles, which the tracker has
// not seen yet. We keep the older pair here and derive from both pairs which
// banks, queue entries and return slots are taken, and where column commands
// and ACTs may start in the current cycle. Column and ACT spacing is exact
// (tCCD, turnarounds, tRRD and the fourth ACT back), so row hits run back to
// back, and everything else is covered by masking the banks involved. The
// column lane holds a RD, a WR or the PRE of an ACT and PRE pair. What the
// older pair means for each entry is found a cycle ahead, against the stage 1
// banks, while that pair is still the newest.
module mch_sched_flight
  import mch_pkg::*;
#(
    parameter  int QUEUE_DEPTH = 32,
    localparam int GROUPS      = 1 << BG_W,
    localparam int SLOTS       = SLOTS_PER_CYCLE
) (
    input logic clk,
    input logic rst_n,

    input mch_timing_cfg_t                                  regs_flight_timing_i,
    input logic                                             sched_flight_enable_i,
    input mch_sched_cmd_t                                   sched_flight_col_i,
    input mch_sched_cmd_t                                   sched_flight_other_i,
    input logic                                             sched_flight_col_read_i,
    input logic                                             sched_flight_col_write_i,
    input logic                                             sched_flight_col_pre_i,
    input logic                                             sched_flight_other_one_i,
    input logic                                             sched_flight_other_all_i,
    input logic                                             sched_flight_other_index_i,
    input logic                                             sched_flight_other_act_i,
    input logic                                             sched_flight_other_refresh_i,
    input logic            [QUEUE_DEPTH-1:0]                sched_flight_rq_picked_i,
    input logic            [QUEUE_DEPTH-1:0]                sched_flight_wq_picked_i,
    input logic            [            2:0][    SLOTS-1:0] sched_flight_faw_slots_i,
    input logic            [QUEUE_DEPTH-1:0][BANK_ID_W-1:0] sched_flight_rq_bank_s1_i,
    input logic            [QUEUE_DEPTH-1:0][BANK_ID_W-1:0] sched_flight_wq_bank_s1_i,
    input logic            [QUEUE_DEPTH-1:0]                sched_flight_wq_write_s1_i,
    input logic            [QUEUE_DEPTH-1:0][BANK_ID_W-1:0] sched_flight_rq_bank_i,
    input logic            [QUEUE_DEPTH-1:0][BANK_ID_W-1:0] sched_flight_wq_bank_i,
    input logic            [QUEUE_DEPTH-1:0]                sched_flight_wq_write_i,

    output logic [  NUM_BANKS-1:0]            flight_sched_busy_any_o,
    output logic [QUEUE_DEPTH-1:0]            flight_sched_rq_col_busy_o,
    output logic [QUEUE_DEPTH-1:0]            flight_sched_rq_page_busy_o,
    output logic [QUEUE_DEPTH-1:0]            flight_sched_wq_col_busy_o,
    output logic [QUEUE_DEPTH-1:0]            flight_sched_wq_page_busy_o,
    output logic                              flight_sched_refresh_o,
    output logic [QUEUE_DEPTH-1:0]            flight_sched_rq_picked_o,
    output logic [QUEUE_DEPTH-1:0]            flight_sched_wq_picked_o,
    output logic [  RET_SLOTS-1:0]            flight_sched_ret_named_o,
    output logic [QUEUE_DEPTH-1:0]            flight_sched_rq_col_fits_o,
    output logic [QUEUE_DEPTH-1:0]            flight_sched_wq_col_fits_o,
    output logic [QUEUE_DEPTH-1:0]            flight_sched_rq_act_fits_o,
    output logic [QUEUE_DEPTH-1:0]            flight_sched_wq_act_fits_o,
    output logic [     GROUPS-1:0][SLOTS-1:0] flight_sched_rd_slots_o,
    output logic [     GROUPS-1:0][SLOTS-1:0] flight_sched_wr_slots_o,
    output logic [     GROUPS-1:0][SLOTS-1:0] flight_sched_act_slots_o,
    output logic [      SLOTS-1:0]            flight_sched_faw_slots_o
);

  localparam int DELAY_W = NCK_W + 2;
  localparam int TWO_SLOT_LAST = 2;

  typedef logic [SLOTS-1:0] slots_t;

  // Slots at which a command may start in this cycle after one placed one or
  // two cycles ago, by the slot of that earlier command. The table follows
  // the timing registers, which keeps the arithmetic out of the select loop.
  typedef slots_t [SLOTS-1:0] after_t;

  typedef struct packed {
    after_t rd_after_rd_l;
    after_t rd_after_rd_s;
    after_t rd_after_wr_l;
    after_t rd_after_wr_s;
    after_t wr_after_wr_l;
    after_t wr_after_wr_s;
    after_t wr_after_rd;
    after_t act_after_act_l;
    after_t act_after_act_s;
  } table_t;

  function automatic after_t after(logic [DELAY_W-1:0] delay, int cycles_ago);
    after_t result;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int x = 0; x < SLOTS; x++) begin
        result[slot][x] = (slot + int'(delay) - SLOTS * cycles_ago <= x);
      end
    end
    return result;
  endfunction

  function automatic logic [NUM_BANKS-1:0] banks_of(
      logic valid, mch_cmd_e command, logic [BG_W-1:0] group, logic [BANK_W-1:0] bank);
    logic [NUM_BANKS-1:0] banks;
    for (int b = 0; b < NUM_BANKS; b++) begin
      unique case (command)
        CMD_ACT, CMD_PRE, CMD_RD, CMD_WR: banks[b] = (BANK_ID_W'(b) == {group, bank});
        CMD_PREAB, CMD_REFAB, CMD_RFMAB: banks[b] = 1'b1;
        CMD_PRESB, CMD_REFSB, CMD_RFMSB: banks[b] = (BANK_W'(b) == bank);
        default: banks[b] = 1'b0;
      endcase
    end
    return valid ? banks : '0;
  endfunction

  function automatic logic touches(logic valid, mch_cmd_e command, logic [BG_W-1:0] group,
                                   logic [BANK_W-1:0] bank, logic [BANK_ID_W-1:0] entry_bank);
    logic hit;
    unique case (command)
      CMD_ACT, CMD_PRE, CMD_RD, CMD_WR: hit = (entry_bank == {group, bank});
      CMD_PREAB, CMD_REFAB, CMD_RFMAB: hit = 1'b1;
      CMD_PRESB, CMD_REFSB, CMD_RFMSB: hit = (entry_bank[BANK_W-1:0] == bank);
      default: hit = 1'b0;
    endcase
    return valid && hit;
  endfunction

  // Start table
  table_t [1:0] table_q;
  table_t [1:0] table_next;
  logic [DELAY_W-1:0] write_to_read_l;
  logic [DELAY_W-1:0] write_to_read_s;

  assign write_to_read_l = DELAY_W'(regs_flight_timing_i.t_cwl) + DELAY_W'(BEATS_PER_BURST / 2)
                           + DELAY_W'(regs_flight_timing_i.t_wtr_l);
  assign write_to_read_s = DELAY_W'(regs_flight_timing_i.t_cwl) + DELAY_W'(BEATS_PER_BURST / 2)
                           + DELAY_W'(regs_flight_timing_i.t_wtr_s);

  for (genvar k = 0; k < 2; k++) begin : g_table
    assign table_next[k] = '{
            rd_after_rd_l: after(DELAY_W'(regs_flight_timing_i.t_ccd_l), k + 1),
            rd_after_rd_s: after(DELAY_W'(regs_flight_timing_i.t_ccd_s), k + 1),
            rd_after_wr_l: after(write_to_read_l, k + 1),
            rd_after_wr_s: after(write_to_read_s, k + 1),
            wr_after_wr_l: after(DELAY_W'(regs_flight_timing_i.t_ccd_l_wr), k + 1),
            wr_after_wr_s: after(DELAY_W'(regs_flight_timing_i.t_ccd_s), k + 1),
            wr_after_rd: after(DELAY_W'(regs_flight_timing_i.t_rtw), k + 1),
            act_after_act_l: after(DELAY_W'(regs_flight_timing_i.t_rrd_l), k + 1),
            act_after_act_s: after(DELAY_W'(regs_flight_timing_i.t_rrd_s), k + 1)
        };
  end

  // Timing registers only change while the controller is idle. The table
  // loads when the fields that it is made of change, a compare that starts
  // from the register file in parallel with the arithmetic.
  typedef logic [9*NCK_W-1:0] fields_t;

  fields_t fields;
  fields_t fields_q;
  logic    table_valid_q;

  assign fields = {
    regs_flight_timing_i.t_ccd_l,
    regs_flight_timing_i.t_ccd_s,
    regs_flight_timing_i.t_ccd_l_wr,
    regs_flight_timing_i.t_cwl,
    regs_flight_timing_i.t_wtr_l,
    regs_flight_timing_i.t_wtr_s,
    regs_flight_timing_i.t_rtw,
    regs_flight_timing_i.t_rrd_l,
    regs_flight_timing_i.t_rrd_s
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_q       <= '0;
      fields_q      <= '0;
      table_valid_q <= 1'b0;
    end else if (!table_valid_q || (fields_q != fields)) begin
      table_q       <= table_next;
      fields_q      <= fields;
      table_valid_q <= 1'b1;
    end
  end

  logic unused_timing;
  assign unused_timing = ^{regs_flight_timing_i.t_cl, regs_flight_timing_i.t_rcd,
                           regs_flight_timing_i.t_rp, regs_flight_timing_i.t_ras,
                           regs_flight_timing_i.t_rc, regs_flight_timing_i.t_faw,
                           regs_flight_timing_i.t_rtp, regs_flight_timing_i.t_wr,
                           regs_flight_timing_i.t_mrd, regs_flight_timing_i.t_mrw,
                           regs_flight_timing_i.t_rfc, regs_flight_timing_i.t_rfcsb,
                           regs_flight_timing_i.t_refsbrd, regs_flight_timing_i.t_refi};

  // Older pair
  mch_sched_cmd_t col_q;
  mch_sched_cmd_t other_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_q <= '0;
    end else if (sched_flight_col_i.valid || col_q.valid) begin
      col_q <= sched_flight_col_i;
    end
  end

  // The older lane 1 command's opcode is decoded as it is registered,
  // because its refresh flag gates every ACT candidate of the select stage
  logic other_refresh_q;
  logic other_act_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      other_q         <= '0;
      other_refresh_q <= 1'b0;
      other_act_q     <= 1'b0;
    end else if (sched_flight_other_i.valid || other_q.valid) begin
      other_q         <= sched_flight_other_i;
      other_refresh_q <= sched_flight_other_i.valid
                         && (sched_flight_other_i.cmd.cmd inside {CMD_REFAB, CMD_REFSB,
                                                                  CMD_RFMAB, CMD_RFMSB});
      other_act_q     <= sched_flight_other_i.valid && (sched_flight_other_i.cmd.cmd == CMD_ACT);
    end
  end

  mch_sched_cmd_t [1:0] col;
  mch_sched_cmd_t [1:0] other;

  assign col   = {col_q, sched_flight_col_i};
  assign other = {other_q, sched_flight_other_i};

  // Banks, entries and return slots taken
  // Entries compare their bank with the newest pair directly, through the
  // kind flags that the scheduler registers with it. The same compare against
  // the stage 1 banks is registered, and gives the older pair's share in the
  // next cycle without a decode in the select loop.
  function automatic logic near(logic one, logic all, logic index, logic [BG_W-1:0] group,
                                logic [BANK_W-1:0] bank, logic [BANK_ID_W-1:0] entry_bank);
    return (one && (entry_bank == {group, bank})) || all
           || (index && (entry_bank[BANK_W-1:0] == bank));
  endfunction

  logic [NUM_BANKS-1:0] new_other_banks;
  logic [NUM_BANKS-1:0] new_col_banks;
  logic                 new_pre;
  logic [NUM_BANKS-1:0] new_any_banks;
  logic [NUM_BANKS-1:0] old_any_banks_q;

  assign new_other_banks = banks_of(
      sched_flight_other_i.valid,
      sched_flight_other_i.cmd.cmd,
      sched_flight_other_i.cmd.bg,
      sched_flight_other_i.cmd.bank
  );

  // A PRE in the column lane also holds off column commands to its bank
  assign new_pre = sched_flight_col_pre_i;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_col_bank
    assign new_col_banks[b] = sched_flight_col_i.valid
        && ({sched_flight_col_i.cmd.bg, sched_flight_col_i.cmd.bank} == BANK_ID_W'(b));
  end

  assign new_any_banks = new_other_banks | new_col_banks;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old_any_banks_q <= '0;
    end else if ((|new_any_banks) || (|old_any_banks_q)) begin
      old_any_banks_q <= new_any_banks;
    end
  end

  assign flight_sched_busy_any_o = new_any_banks | old_any_banks_q;

  logic [QUEUE_DEPTH-1:0] rq_col_busy_s1;
  logic [QUEUE_DEPTH-1:0] rq_page_busy_s1;
  logic [QUEUE_DEPTH-1:0] wq_col_busy_s1;
  logic [QUEUE_DEPTH-1:0] wq_page_busy_s1;
  logic [QUEUE_DEPTH-1:0] rq_old_col_busy_q;
  logic [QUEUE_DEPTH-1:0] rq_old_page_busy_q;
  logic [QUEUE_DEPTH-1:0] wq_old_col_busy_q;
  logic [QUEUE_DEPTH-1:0] wq_old_page_busy_q;

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_entry
    logic rq_other;
    logic rq_col;
    logic wq_other;
    logic wq_col;
    logic rq_other_s1;
    logic rq_col_s1;
    logic wq_other_s1;
    logic wq_col_s1;

    assign rq_other = near(
        sched_flight_other_one_i,
        sched_flight_other_all_i,
        sched_flight_other_index_i,
        sched_flight_other_i.cmd.bg,
        sched_flight_other_i.cmd.bank,
        sched_flight_rq_bank_i[i]
    );
    assign rq_col = sched_flight_col_i.valid
        && (sched_flight_rq_bank_i[i] == {sched_flight_col_i.cmd.bg, sched_flight_col_i.cmd.bank});
    assign wq_other = near(
        sched_flight_other_one_i,
        sched_flight_other_all_i,
        sched_flight_other_index_i,
        sched_flight_other_i.cmd.bg,
        sched_flight_other_i.cmd.bank,
        sched_flight_wq_bank_i[i]
    );
    assign wq_col = sched_flight_col_i.valid
        && (sched_flight_wq_bank_i[i] == {sched_flight_col_i.cmd.bg, sched_flight_col_i.cmd.bank});

    assign rq_other_s1 = touches(
        sched_flight_other_i.valid,
        sched_flight_other_i.cmd.cmd,
        sched_flight_other_i.cmd.bg,
        sched_flight_other_i.cmd.bank,
        sched_flight_rq_bank_s1_i[i]
    );
    assign rq_col_s1 = sched_flight_col_i.valid && (sched_flight_rq_bank_s1_i[i]
                                                    == {sched_flight_col_i.cmd.bg, sched_flight_col_i.cmd.bank});
    assign wq_other_s1 = touches(
        sched_flight_other_i.valid,
        sched_flight_other_i.cmd.cmd,
        sched_flight_other_i.cmd.bg,
        sched_flight_other_i.cmd.bank,
        sched_flight_wq_bank_s1_i[i]
    );
    assign wq_col_s1 = sched_flight_col_i.valid && (sched_flight_wq_bank_s1_i[i]
                                                    == {sched_flight_col_i.cmd.bg, sched_flight_col_i.cmd.bank});

    assign rq_col_busy_s1[i] = rq_other_s1 || (rq_col_s1 && new_pre);
    assign rq_page_busy_s1[i] = rq_other_s1 || rq_col_s1;
    assign wq_col_busy_s1[i] = wq_other_s1 || (wq_col_s1 && new_pre);
    assign wq_page_busy_s1[i] = wq_other_s1 || wq_col_s1;

    assign flight_sched_rq_col_busy_o[i] = rq_other || (rq_col && new_pre) || rq_old_col_busy_q[i];
    assign flight_sched_rq_page_busy_o[i] = rq_other || rq_col || rq_old_page_busy_q[i];
    assign flight_sched_wq_col_busy_o[i] = wq_other || (wq_col && new_pre) || wq_old_col_busy_q[i];
    assign flight_sched_wq_page_busy_o[i] = wq_other || wq_col || wq_old_page_busy_q[i];
  end

  // Entries picked
  // The scheduler registers the grant of the newest column command one-hot,
  // and the older one follows it here.
  logic [QUEUE_DEPTH-1:0] rq_picked_old_q;
  logic [QUEUE_DEPTH-1:0] wq_picked_old_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_picked_old_q <= '0;
      wq_picked_old_q <= '0;
    end else begin
      if ((|sched_flight_rq_picked_i) || (|rq_picked_old_q)) begin
        rq_picked_old_q <= sched_flight_rq_picked_i;
      end
      if ((|sched_flight_wq_picked_i) || (|wq_picked_old_q)) begin
        wq_picked_old_q <= sched_flight_wq_picked_i;
      end
    end
  end

  assign flight_sched_rq_picked_o = sched_flight_rq_picked_i | rq_picked_old_q;
  assign flight_sched_wq_picked_o = sched_flight_wq_picked_i | wq_picked_old_q;

  always_comb begin
    flight_sched_refresh_o = sched_flight_other_refresh_i || other_refresh_q;
    flight_sched_ret_named_o = '0;
    if (sched_flight_col_read_i) begin
      flight_sched_ret_named_o[sched_flight_col_i.ret_slot] = 1'b1;
    end
    if (col_q.valid && (col_q.cmd.cmd == CMD_RD)) begin
      flight_sched_ret_named_o[col_q.ret_slot] = 1'b1;
    end
  end

  // Column and ACT spacing
  // The older pair's spacing is registered per bank group a cycle ahead. The
  // newest pair gives one mask for its own bank group and one for the others,
  // and each entry only compares its group with the newest command's.
  typedef struct packed {
    slots_t rd;
    slots_t wr;
    slots_t act;
  } spacing_t;

  spacing_t [GROUPS-1:0] old_spacing_q;
  spacing_t [GROUPS-1:0] old_spacing_next;
  spacing_t              new_same;
  spacing_t              new_other;

  function automatic spacing_t spacing(
      logic col_valid, logic col_write, logic [SLOT_IDX_W-1:0] col_slot, logic act_valid,
      logic [SLOT_IDX_W-1:0] act_slot, table_t after_table, logic same_group);
    spacing_t result;
    result = '1;
    if (col_valid && col_write) begin
      result.rd = same_group ? after_table.rd_after_wr_l[col_slot]
                             : after_table.rd_after_wr_s[col_slot];
      result.wr = same_group ? after_table.wr_after_wr_l[col_slot]
                             : after_table.wr_after_wr_s[col_slot];
    end else if (col_valid) begin
      result.rd = same_group ? after_table.rd_after_rd_l[col_slot]
                             : after_table.rd_after_rd_s[col_slot];
      result.wr = after_table.wr_after_rd[col_slot];
    end
    if (act_valid) begin
      result.act = same_group ? after_table.act_after_act_l[act_slot]
                              : after_table.act_after_act_s[act_slot];
    end
    return result;
  endfunction

  logic new_column;
  logic new_col_write;
  logic new_act;

  assign new_column = sched_flight_col_read_i || sched_flight_col_write_i;
  assign new_col_write = sched_flight_col_write_i;
  assign new_act = sched_flight_other_act_i;
  assign new_same = spacing(
      new_column,
      new_col_write,
      sched_flight_col_i.slot,
      new_act,
      sched_flight_other_i.slot,
      table_q[0],
      1'b1
  );
  assign new_other = spacing(
      new_column,
      new_col_write,
      sched_flight_col_i.slot,
      new_act,
      sched_flight_other_i.slot,
      table_q[0],
      1'b0
  );

  // The same for the next cycle, when the newest pair has become the older
  spacing_t old_same;
  spacing_t old_other;

  assign old_same = spacing(
      new_column,
      new_col_write,
      sched_flight_col_i.slot,
      new_act,
      sched_flight_other_i.slot,
      table_q[1],
      1'b1
  );
  assign old_other = spacing(
      new_column,
      new_col_write,
      sched_flight_col_i.slot,
      new_act,
      sched_flight_other_i.slot,
      table_q[1],
      1'b0
  );

  // The ACT's bank group and the column command's can differ, so each side
  // takes its own group for the same-group masks.
  function automatic spacing_t spacing_for(logic [BG_W-1:0] group, spacing_t same,
                                           spacing_t other_groups, logic [BG_W-1:0] col_group,
                                           logic [BG_W-1:0] act_group);
    spacing_t result;
    result.rd  = (group == col_group) ? same.rd : other_groups.rd;
    result.wr  = (group == col_group) ? same.wr : other_groups.wr;
    result.act = (group == act_group) ? same.act : other_groups.act;
    return result;
  endfunction

  for (genvar g = 0; g < GROUPS; g++) begin : g_spacing
    spacing_t newest;
    spacing_t older;

    assign older = spacing_for(
        BG_W'(g), old_same, old_other, sched_flight_col_i.cmd.bg, sched_flight_other_i.cmd.bg
    );
    assign old_spacing_next[g] = older;
    assign newest = spacing_for(
        BG_W'(g), new_same, new_other, sched_flight_col_i.cmd.bg, sched_flight_other_i.cmd.bg
    );

    assign flight_sched_rd_slots_o[g] = old_spacing_q[g].rd & newest.rd;
    assign flight_sched_wr_slots_o[g] = old_spacing_q[g].wr & newest.wr;
    assign flight_sched_act_slots_o[g] = old_spacing_q[g].act & newest.act;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old_spacing_q <= '1;
    end else if (col[0].valid || other[0].valid || col[1].valid || other[1].valid) begin
      old_spacing_q <= old_spacing_next;
    end
  end

  // Per entry, the bit that says a two-slot command still fits this cycle.
  // The older pair's part is taken in stage 1 from the spacing that the
  // newest pair leaves for the next cycle, the same value that the older
  // spacing register loads.
  logic [QUEUE_DEPTH-1:0] rq_col_fits_s1;
  logic [QUEUE_DEPTH-1:0] wq_col_fits_s1;
  logic [QUEUE_DEPTH-1:0] rq_act_fits_s1;
  logic [QUEUE_DEPTH-1:0] wq_act_fits_s1;
  logic [QUEUE_DEPTH-1:0] rq_old_col_fits_q;
  logic [QUEUE_DEPTH-1:0] wq_old_col_fits_q;
  logic [QUEUE_DEPTH-1:0] rq_old_act_fits_q;
  logic [QUEUE_DEPTH-1:0] wq_old_act_fits_q;

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_fit
    logic     [BG_W-1:0] rq_group;
    logic     [BG_W-1:0] wq_group;
    logic                rq_col_same;
    logic                wq_col_same;
    logic                rq_act_same;
    logic                wq_act_same;
    slots_t              wq_same;
    slots_t              wq_others;
    logic     [BG_W-1:0] rq_group_s1;
    logic     [BG_W-1:0] wq_group_s1;
    spacing_t            wq_old_s1;

    assign rq_group = sched_flight_rq_bank_i[i][BANK_ID_W-1-:BG_W];
    assign wq_group = sched_flight_wq_bank_i[i][BANK_ID_W-1-:BG_W];
    assign rq_col_same = (rq_group == sched_flight_col_i.cmd.bg);
    assign wq_col_same = (wq_group == sched_flight_col_i.cmd.bg);
    assign rq_act_same = (rq_group == sched_flight_other_i.cmd.bg);
    assign wq_act_same = (wq_group == sched_flight_other_i.cmd.bg);
    assign wq_same = sched_flight_wq_write_i[i] ? new_same.wr : new_same.rd;
    assign wq_others = sched_flight_wq_write_i[i] ? new_other.wr : new_other.rd;

    assign rq_group_s1 = sched_flight_rq_bank_s1_i[i][BANK_ID_W-1-:BG_W];
    assign wq_group_s1 = sched_flight_wq_bank_s1_i[i][BANK_ID_W-1-:BG_W];
    assign wq_old_s1 = spacing_for(
        wq_group_s1, old_same, old_other, sched_flight_col_i.cmd.bg, sched_flight_other_i.cmd.bg
    );
    assign rq_col_fits_s1[i] = (rq_group_s1 == sched_flight_col_i.cmd.bg) ? old_same.rd[TWO_SLOT_LAST]
                                                                          : old_other.rd[TWO_SLOT_LAST];
    assign wq_col_fits_s1[i] = sched_flight_wq_write_s1_i[i] ? wq_old_s1.wr[TWO_SLOT_LAST]
                                                             : wq_old_s1.rd[TWO_SLOT_LAST];
    assign rq_act_fits_s1[i] = (rq_group_s1 == sched_flight_other_i.cmd.bg)
        ? old_same.act[TWO_SLOT_LAST] : old_other.act[TWO_SLOT_LAST];
    assign wq_act_fits_s1[i] = wq_old_s1.act[TWO_SLOT_LAST];

    assign flight_sched_rq_col_fits_o[i] = rq_old_col_fits_q[i]
        && (rq_col_same ? new_same.rd[TWO_SLOT_LAST] : new_other.rd[TWO_SLOT_LAST]);
    assign flight_sched_wq_col_fits_o[i] = wq_old_col_fits_q[i]
        && (wq_col_same ? wq_same[TWO_SLOT_LAST] : wq_others[TWO_SLOT_LAST]);
    assign flight_sched_rq_act_fits_o[i] = rq_old_act_fits_q[i]
        && (rq_act_same ? new_same.act[TWO_SLOT_LAST] : new_other.act[TWO_SLOT_LAST]);
    assign flight_sched_wq_act_fits_o[i] = wq_old_act_fits_q[i]
        && (wq_act_same ? new_same.act[TWO_SLOT_LAST] : new_other.act[TWO_SLOT_LAST]);
  end

  // Stage 2 registers of the older pair, loaded with the lookups
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_old_col_busy_q  <= '0;
      rq_old_page_busy_q <= '0;
      wq_old_col_busy_q  <= '0;
      wq_old_page_busy_q <= '0;
      rq_old_col_fits_q  <= '1;
      wq_old_col_fits_q  <= '1;
      rq_old_act_fits_q  <= '1;
      wq_old_act_fits_q  <= '1;
    end else if (sched_flight_enable_i) begin
      rq_old_col_busy_q  <= rq_col_busy_s1;
      rq_old_page_busy_q <= rq_page_busy_s1;
      wq_old_col_busy_q  <= wq_col_busy_s1;
      wq_old_page_busy_q <= wq_page_busy_s1;
      rq_old_col_fits_q  <= rq_col_fits_s1;
      wq_old_col_fits_q  <= wq_col_fits_s1;
      rq_old_act_fits_q  <= rq_act_fits_s1;
      wq_old_act_fits_q  <= wq_act_fits_s1;
    end
  end

  // The fourth ACT back may be one the tracker has not seen yet
  logic [1:0] acts;

  assign acts = 2'(sched_flight_other_act_i) + 2'(other_act_q);

  always_comb begin
    unique case (acts)
      2'd0: flight_sched_faw_slots_o = sched_flight_faw_slots_i[0];
      2'd1: flight_sched_faw_slots_o = sched_flight_faw_slots_i[1];
      default: flight_sched_faw_slots_o = sched_flight_faw_slots_i[2];
    endcase
  end

endmodule
