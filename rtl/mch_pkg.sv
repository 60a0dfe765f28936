// Shared widths, encodings and the structs that pass between units
package mch_pkg;

  // Host side
  localparam int MAX_HOSTS = 16;
  localparam int HOST_W = 4;
  localparam int TAG_W = 16;
  localparam int ADDR_W = 34;  // line address, byte address bits 39:6
  localparam int LINE_W = 512;
  localparam int MASK_W = 64;
  localparam int INGRESS_SLOTS = 32;
  localparam int SLOT_W = 5;
  localparam int CREDIT_W = 6;
  localparam int NODATA_POOL = 32;
  localparam int ARB_INSERT_LAT = 3;  // arbiter grant to insert
  localparam int WR_BLOCK_LEAD = 4;  // write block seen in cycle t bars a write insert in t+4

  // Pool table
  localparam int POOL_EXTENTS = 64;
  localparam int EXTENT_IDX_W = 6;
  localparam int GRANULE_SHIFT = 22;  // 256 MiB in lines
  localparam int GRANULE_W = ADDR_W - GRANULE_SHIFT;

  // Subchannel queues and buffers
  localparam int SUBCH_PER_CHANNEL = 2;
  localparam int QIDX_W = 5;
  localparam int RET_SLOTS = 16;
  localparam int RET_IDX_W = 4;
  localparam int AGE_W = 16;

  // DRAM geometry, one rank of x4 parts
  localparam int RANK_W = 1;
  localparam int BG_W = 3;
  localparam int BANK_W = 2;
  localparam int BANK_ID_W = BG_W + BANK_W;
  localparam int NUM_BANKS = 32;
  localparam int ROW_W = 16;
  localparam int COL_W = 7;  // burst index, CA column is {col, 4'b0}
  localparam int MR_W = 8;

  // Data bus and code
  localparam int NUM_CHIPS = 10;
  localparam int DATA_CHIPS = 8;
  localparam int CHIP_IDX_W = 4;
  localparam int NIBBLE_W = 4;
  localparam int BEAT_W = NUM_CHIPS * NIBBLE_W;
  localparam int BEATS_PER_CYCLE = 8;
  localparam int BEATS_PER_BURST = 16;
  localparam int SYM_W = 8;
  localparam int CODEWORDS = 8;
  localparam int CODEWORDS_PER_HALF = 4;
  localparam int HALF_DATA_W = CODEWORDS_PER_HALF * DATA_CHIPS * SYM_W;
  localparam int SLOTS_PER_CYCLE = 4;
  localparam int SLOT_IDX_W = 2;

  // Registers
  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;
  localparam int NCK_W = 10;
  localparam int REFI_W = 16;
  localparam int MAP_FIELDS = 30;
  localparam int MAP_SEL_W = 6;
  localparam int INIT_ENTRIES = 32;
  localparam int INIT_IDX_W = 5;
  localparam int WAIT_W = 16;
  localparam int DEBT_W = 4;
  localparam int MAX_REFRESH_DEBT = 8;

  // Address map select order in mch_map_cfg_t.sel
  localparam int MAP_CHANNEL = 0;
  localparam int MAP_SUBCH = 1;
  localparam int MAP_BG = 2;
  localparam int MAP_BANK = MAP_BG + BG_W;
  localparam int MAP_ROW = MAP_BANK + BANK_W;
  localparam int MAP_COL = MAP_ROW + ROW_W;

  typedef enum logic [1:0] {
    OP_READ          = 2'd0,
    OP_WRITE         = 2'd1,
    OP_WRITE_PARTIAL = 2'd2
  } mch_opcode_e;

  typedef enum logic [1:0] {
    RSP_OK     = 2'd0,
    RSP_POISON = 2'd1,
    RSP_ERROR  = 2'd2
  } mch_rsp_status_e;

  typedef struct packed {
    logic [HOST_W-1:0] host;
    logic [TAG_W-1:0]  tag;
    logic [ADDR_W-1:0] addr;
    mch_opcode_e       opcode;
    logic              poison;
  } mch_req_t;

  typedef struct packed {
    logic [HOST_W-1:0] host;
    logic [TAG_W-1:0]  tag;
    mch_rsp_status_e   status;
  } mch_rsp_t;

  typedef struct packed {
    logic [BG_W-1:0]   bg;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
    logic [COL_W-1:0]  col;
  } mch_dram_addr_t;

  // DFI commands, one per DRAM-clock slot
  typedef enum logic [3:0] {
    CMD_NOP   = 4'd0,
    CMD_ACT   = 4'd1,
    CMD_RD    = 4'd2,
    CMD_WR    = 4'd3,
    CMD_PRE   = 4'd4,
    CMD_PREAB = 4'd5,
    CMD_PRESB = 4'd6,
    CMD_REFAB = 4'd7,
    CMD_REFSB = 4'd8,
    CMD_RFMAB = 4'd9,
    CMD_RFMSB = 4'd10,
    CMD_MRW   = 4'd11
  } mch_cmd_e;

  typedef struct packed {
    mch_cmd_e          cmd;
    logic [RANK_W-1:0] rank;
    logic [BG_W-1:0]   bg;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
    logic [COL_W-1:0]  col;
    logic [MR_W-1:0]   mr_addr;
    logic [MR_W-1:0]   mr_op;
  } mch_dfi_cmd_t;

  typedef mch_dfi_cmd_t [SLOTS_PER_CYCLE-1:0] mch_dfi_slots_t;
  typedef logic [BEATS_PER_CYCLE-1:0][BEAT_W-1:0] mch_dfi_beats_t;
  typedef logic [BEATS_PER_BURST-1:0][BEAT_W-1:0] mch_burst_t;

  // Configuration from the register file
  typedef struct packed {
    logic [NCK_W-1:0]  t_cl;
    logic [NCK_W-1:0]  t_cwl;
    logic [NCK_W-1:0]  t_rcd;
    logic [NCK_W-1:0]  t_rp;
    logic [NCK_W-1:0]  t_ras;
    logic [NCK_W-1:0]  t_rc;
    logic [NCK_W-1:0]  t_rrd_s;
    logic [NCK_W-1:0]  t_rrd_l;
    logic [NCK_W-1:0]  t_faw;
    logic [NCK_W-1:0]  t_ccd_s;
    logic [NCK_W-1:0]  t_ccd_l;
    logic [NCK_W-1:0]  t_ccd_l_wr;
    logic [NCK_W-1:0]  t_wtr_s;
    logic [NCK_W-1:0]  t_wtr_l;
    logic [NCK_W-1:0]  t_rtw;
    logic [NCK_W-1:0]  t_rtp;
    logic [NCK_W-1:0]  t_wr;
    logic [NCK_W-1:0]  t_mrd;
    logic [NCK_W-1:0]  t_mrw;
    logic [NCK_W-1:0]  t_rfc;
    logic [NCK_W-1:0]  t_rfcsb;
    logic [NCK_W-1:0]  t_refsbrd;
    logic [REFI_W-1:0] t_refi;
  } mch_timing_cfg_t;

  typedef struct packed {logic [MAP_FIELDS-1:0][MAP_SEL_W-1:0] sel;} mch_map_cfg_t;

  typedef struct packed {
    logic                 valid;
    logic                 read_only;
    logic [HOST_W-1:0]    host;
    logic [GRANULE_W-1:0] limit;
    logic [GRANULE_W-1:0] base;
  } mch_extent_t;

  typedef mch_extent_t [POOL_EXTENTS-1:0] mch_pool_cfg_t;

  typedef struct packed {logic [MAX_HOSTS-1:0][CREDIT_W-1:0] credits;} mch_ingress_cfg_t;

  typedef struct packed {
    logic [MAX_HOSTS-1:0][7:0]          quantum;
    logic [MAX_HOSTS-1:0][CREDIT_W-1:0] cap_rd;
    logic [MAX_HOSTS-1:0][CREDIT_W-1:0] cap_wr;
    logic [AGE_W-1:0]                   age_limit;
  } mch_arb_cfg_t;

  typedef struct packed {
    logic [QIDX_W:0]  wr_high;
    logic [QIDX_W:0]  wr_low;
    logic [AGE_W-1:0] age_cap;
  } mch_sched_cfg_t;

  typedef struct packed {
    logic              enable;
    logic              same_bank;
    logic [DEBT_W-1:0] debt_limit;
  } mch_refresh_cfg_t;

  typedef struct packed {
    logic                  valid;
    logic [CHIP_IDX_W-1:0] chip;
  } mch_failed_chip_t;

  typedef struct packed {
    mch_cmd_e          cmd;
    logic [BG_W-1:0]   bg;
    logic [BANK_W-1:0] bank;
    logic [MR_W-1:0]   mr_addr;
    logic [MR_W-1:0]   mr_op;
    logic [WAIT_W-1:0] wait_cycles;
  } mch_init_entry_t;

  typedef struct packed {
    logic              init_done;
    logic              idle;
    logic [DEBT_W-1:0] refresh_debt;
    logic              refresh_lost;  // one-cycle pulse per tick that could not be added
    logic              scrub_done;  // one-cycle pulse per scrub that ended
    logic              phy_error;
    logic              rh_hot;  // one-cycle pulse per row that became hot
    logic              scrub_busy;  // reserved scrub entry occupied
  } mch_sub_status_t;

  // Patrol scrub
  localparam int SCRUB_PERIOD_W = 24;

  typedef struct packed {
    logic                      enable;
    logic [SCRUB_PERIOD_W-1:0] period;
    logic [ROW_W-1:0]          row_first;
    logic [ROW_W-1:0]          row_last;
  } mch_scrub_cfg_t;

  // Error log
  localparam int RECORD_DEPTH = 32;
  localparam int RECORD_COUNT_W = 6;
  localparam int EVENT_FIFO_DEPTH = 4;
  localparam int CHIP_COUNT_W = 16;
  localparam int LOST_COUNT_W = 16;
  localparam int OVERFLOW_W = 8;
  localparam int SUBCH_IDX_W = 2;

  typedef enum logic [2:0] {
    EVT_CORRECTED     = 3'd0,
    EVT_UNCORRECTABLE = 3'd1,
    EVT_ROW_HAMMER    = 3'd2,
    EVT_REPLAY_FAIL   = 3'd3,
    EVT_PHY_DATA      = 3'd4
  } mch_event_kind_e;

  typedef enum logic [1:0] {
    EVT_SRC_HOST  = 2'd0,  // host read or forward
    EVT_SRC_MERGE = 2'd1,  // old line of a partial write
    EVT_SRC_SCRUB = 2'd2,
    EVT_SRC_CMD   = 2'd3   // ACT or alert, no data
  } mch_event_src_e;

  // Syndrome pair of the first codeword with a nonzero syndrome
  typedef struct packed {
    logic [2:0]       codeword;
    logic [SYM_W-1:0] s1;
    logic [SYM_W-1:0] s0;
  } mch_event_syndrome_t;

  typedef struct packed {
    logic                  valid;
    mch_event_kind_e       kind;
    mch_event_src_e        src;
    mch_dram_addr_t        dram;
    logic [CHIP_IDX_W-1:0] chip;
    mch_event_syndrome_t   syndrome;
    logic [HOST_W-1:0]     host;
  } mch_event_t;

  typedef struct packed {
    mch_event_kind_e       kind;
    mch_event_src_e        src;
    logic [SUBCH_IDX_W-1:0] subch;
    mch_dram_addr_t        dram;
    logic [CHIP_IDX_W-1:0] chip;
    mch_event_syndrome_t   syndrome;
    logic [HOST_W-1:0]     host;
  } mch_record_t;

  // Record queue entry, the record with its line address
  typedef struct packed {
    mch_record_t       record;
    logic [ADDR_W-1:0] line;
  } mch_record_entry_t;

  typedef struct packed {
    logic [CHIP_COUNT_W-1:0] threshold;  // 0 turns hardware marking off
  } mch_errlog_cfg_t;

  // Interrupt sources, bit positions of IRQ_STATUS and IRQ_ENABLE
  localparam int IRQ_PHY_ERROR = 0;
  localparam int IRQ_RECORD = 1;
  localparam int IRQ_CHIP_FAILED = 2;
  localparam int IRQ_SUBCH_FAILED = 3;
  localparam int IRQ_ROW_HAMMER = 4;
  localparam int IRQ_REFRESH_LOST = 5;
  localparam int IRQ_SOURCES = 6;

  // Alert recovery
  localparam int RETRY_LIMIT_W = 4;
  localparam int ALERT_COUNT_W = 8;
  localparam int READ_MARGIN_W = 8;

  // ACT driven on the DFI, placed or replayed. The scrub mark sits above
  // valid so that the other fields keep the bit positions that the tracker's
  // unit testbench packs.
  typedef struct packed {
    logic              scrub;     // placed for the scrub entry, never on a replay
    logic              valid;
    logic              replayed;  // reopen or replay ACT of a recovery
    logic [BG_W-1:0]   bg;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
    logic [HOST_W-1:0] host;
  } mch_act_report_t;

  // Replayed RD or merge RD, one cycle before it is driven
  typedef struct packed {
    logic                 valid;
    logic [RET_IDX_W-1:0] ret_slot;
  } mch_ret_replay_t;

  // Row-hammer tracker and refresh management
  localparam int RH_HOT_ROWS = 4;
  localparam int RH_COUNT_W = 16;
  localparam int RAA_W = 10;
  localparam int RH_CLEAR_W = 16;

  typedef struct packed {
    logic              valid;
    logic [BG_W-1:0]   bg;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
  } mch_hot_row_t;

  typedef mch_hot_row_t [RH_HOT_ROWS-1:0] mch_hot_rows_t;

  // RFM asked for by the tracker, or placed by the scheduler
  typedef struct packed {
    logic              valid;
    logic              all_bank;
    logic [BG_W-1:0]   bg;
    logic [BANK_W-1:0] bank;
  } mch_rfm_t;

  typedef struct packed {
    logic                  enable;
    logic                  rfm_all_bank;
    logic [RH_COUNT_W-1:0] limit;
    logic [RH_CLEAR_W-1:0] clear_period;  // in refresh ticks
  } mch_rh_cfg_t;

  typedef struct packed {
    logic [RAA_W-1:0] initial_threshold;
    logic [RAA_W-1:0] max_threshold;
    logic [RAA_W-1:0] ref_decrement;
  } mch_raa_cfg_t;

  // Tracker internals, shared with its checker
  localparam int RH_ENTRY_IDX_W = 4;  // up to 16 rows per bank
  localparam int RH_GENERATION_W = 2;

  typedef struct packed {
    logic                       valid;
    logic                       is_act;      // else a release
    logic [BANK_ID_W-1:0]       bank_id;
    logic [ROW_W-1:0]           row;
    logic [HOST_W-1:0]          host;
    logic                       scrub;
    logic [RH_GENERATION_W-1:0] generation;
  } mch_rh_op_t;

  typedef enum logic [1:0] {
    HOT_FREE     = 2'd0,
    HOT_HELD     = 2'd1,
    HOT_RELEASED = 2'd2,  // RFM placed, release not issued yet
    HOT_ISSUED   = 2'd3
  } mch_hot_state_e;

  typedef struct packed {
    mch_hot_state_e            state;
    logic [BANK_ID_W-1:0]      bank_id;
    logic [ROW_W-1:0]          row;
    logic [RH_ENTRY_IDX_W-1:0] index;    // table entry when the row became hot
  } mch_hot_entry_t;

  // Row that passed the hot check, entering the hot table or waiting
  typedef struct packed {
    logic                      valid;
    logic                      released;  // an RFM covered it before it entered
    logic [BANK_ID_W-1:0]      bank_id;
    logic [ROW_W-1:0]          row;
    logic [RH_ENTRY_IDX_W-1:0] index;
    logic [HOST_W-1:0]         host;
    logic                      scrub;
  } mch_hot_wait_t;

  // Ingress to arbiter
  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
    logic [HOST_W-1:0] host;
    logic              channel;
    logic              subch;
    logic              is_write;
  } mch_ingress_new_t;

  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
  } mch_slot_sel_t;

  typedef struct packed {
    logic [HOST_W-1:0] host;
    logic [TAG_W-1:0]  tag;
    mch_opcode_e       opcode;
    logic              poison;
    logic              subch;
    mch_dram_addr_t    dram;
  } mch_ingress_hdr_t;

  // Arbiter to subchannel
  typedef struct packed {
    logic              valid;
    logic              is_write;
    logic              partial;
    logic              poison;
    logic [HOST_W-1:0] host;
    logic [TAG_W-1:0]  tag;
    mch_dram_addr_t    dram;
  } mch_insert_t;

  typedef struct packed {
    logic              rd_valid;
    logic [HOST_W-1:0] rd_host;
    logic              wr_valid;
    logic [HOST_W-1:0] wr_host;
  } mch_release_t;

  // Queues to scheduler
  typedef struct packed {
    logic              ready;
    logic              aged;
    logic [HOST_W-1:0] host;
    mch_dram_addr_t    dram;
  } mch_sched_cand_t;

  typedef enum logic [1:0] {
    SRC_RQ     = 2'd0,
    SRC_WQ_WR  = 2'd1,
    SRC_WQ_MRD = 2'd2,
    SRC_NONE   = 2'd3
  } mch_cmd_src_e;

  // A column command as placed by the scheduler
  typedef struct packed {
    logic                 valid;
    mch_cmd_src_e         src;
    logic [QIDX_W-1:0]    index;
    logic [RET_IDX_W-1:0] ret_slot;
  } mch_col_issue_t;

  typedef struct packed {
    logic                  valid;
    logic [SLOT_IDX_W-1:0] slot;
    mch_dfi_cmd_t          cmd;
    mch_cmd_src_e          src;
    logic [QIDX_W-1:0]     index;
    logic [RET_IDX_W-1:0]  ret_slot;
    logic [HOST_W-1:0]     host;  // of an ACT, 0 otherwise
  } mch_sched_cmd_t;

  // Column command leaving the replay window
  typedef struct packed {
    logic                 valid;
    mch_cmd_src_e         src;
    logic [QIDX_W-1:0]    index;
    logic [RET_IDX_W-1:0] ret_slot;
  } mch_retire_t;

  // Refresh engine to scheduler
  typedef struct packed {
    logic              valid;
    logic              force_now;
    logic              all_bank;
    logic              rfm;  // RFMab or RFMsb instead of a refresh
    logic [BANK_W-1:0] bank;
  } mch_ref_req_t;

  // Read return slot owners
  typedef enum logic [1:0] {
    RET_HOST_READ = 2'd0,
    RET_MERGE     = 2'd1,
    RET_SCRUB     = 2'd2,
    RET_FORWARD   = 2'd3
  } mch_ret_kind_e;

  typedef struct packed {
    logic                 valid;
    logic [RET_IDX_W-1:0] slot;
    mch_ret_kind_e        kind;
    logic [HOST_W-1:0]    host;
    logic [TAG_W-1:0]     tag;
    logic [QIDX_W-1:0]    rq_index;
    logic [QIDX_W-1:0]    wq_index;
    mch_dram_addr_t       dram;
  } mch_ret_alloc_t;

  typedef struct packed {
    logic              valid;
    logic [QIDX_W-1:0] rq_index;
    logic [QIDX_W-1:0] wq_index;
    logic [HOST_W-1:0] host;
    logic [TAG_W-1:0]  tag;
  } mch_fwd_req_t;

  typedef struct packed {
    logic              valid;
    logic [QIDX_W-1:0] rq_index;
    logic [QIDX_W-1:0] wq_index;
  } mch_fwd_done_t;

  typedef struct packed {
    logic              valid;
    logic [QIDX_W-1:0] dst_index;
    logic [QIDX_W-1:0] src_index;
  } mch_merge_req_t;

  typedef struct packed {
    logic              valid;
    logic [QIDX_W-1:0] dst_index;
    logic              src_is_buffer;
    logic [QIDX_W-1:0] src_index;
    logic              poisoned;
  } mch_merge_done_t;

  typedef struct packed {
    logic              valid;
    logic [QIDX_W-1:0] index;
  } mch_wbuf_idx_t;

  // Old line for a merge, from the read return buffer
  typedef struct packed {
    logic              valid;
    logic [QIDX_W-1:0] wq_index;
    logic              uncorrectable;
    logic [LINE_W-1:0] line;
    logic              scrub;  // corrected scrub line, written back whole
  } mch_merge_line_t;

  // Line read from the write buffer for a forward
  typedef struct packed {
    logic              valid;
    logic              poison;
    logic [LINE_W-1:0] line;
  } mch_fwd_line_t;

  // Encoded burst for one WR, in WR issue order
  typedef struct packed {
    logic       valid;
    mch_burst_t burst;
  } mch_wr_burst_t;

  typedef enum logic [1:0] {
    LINE_CLEAN         = 2'd0,
    LINE_CORRECTED     = 2'd1,
    LINE_UNCORRECTABLE = 2'd2,
    LINE_POISON        = 2'd3
  } mch_line_status_e;

  // Half a burst (four codewords) on the read path
  typedef struct packed {
    logic                 valid;
    logic [RET_IDX_W-1:0] ret_slot;
    logic                 half;
    logic                 straddles;  // first beat came the cycle before the cut
    mch_dfi_beats_t       beats;
  } mch_rd_half_t;

  typedef struct packed {
    logic [CODEWORDS_PER_HALF-1:0][1:0][SYM_W-1:0] syndrome;
  } mch_half_syndrome_t;

  typedef struct packed {
    logic                   valid;
    logic [RET_IDX_W-1:0]   ret_slot;
    logic                   half;
    logic [HALF_DATA_W-1:0] data;
    mch_line_status_e       status;
    logic [CHIP_IDX_W-1:0]  chip;
    logic                   erasure;  // decoded with the failed chip as an erasure
    mch_event_syndrome_t    syndrome;
  } mch_dec_half_t;

  // Register reset values
  localparam int TIMING_NCK_REGS = 22;
  localparam logic [NCK_W-1:0] TIMING_RESET[TIMING_NCK_REGS] = '{
      26,  // T_CL
      24,  // T_CWL
      26,  // T_RCD
      26,  // T_RP
      52,  // T_RAS
      78,  // T_RC
      8,  // T_RRD_S
      8,  // T_RRD_L
      32,  // T_FAW
      8,  // T_CCD_S
      8,  // T_CCD_L
      32,  // T_CCD_L_WR
      4,  // T_WTR_S
      16,  // T_WTR_L
      12,  // T_RTW
      12,  // T_RTP
      48,  // T_WR
      23,  // T_MRD
      8,  // T_MRW
      472,  // T_RFC
      208,  // T_RFCSB
      48  // T_REFSBRD
  };
  localparam logic [REFI_W-1:0] REFI_RESET = 16'd6240;
  localparam logic [7:0] REPLAY_WINDOW_RESET = 8'd16;
  localparam logic [RETRY_LIMIT_W-1:0] RETRY_LIMIT_RESET = RETRY_LIMIT_W'(4);
  localparam logic [READ_MARGIN_W-1:0] READ_MARGIN_RESET = READ_MARGIN_W'(4);
  localparam logic [DEBT_W-1:0] DEBT_LIMIT_RESET = DEBT_W'(MAX_REFRESH_DEBT);
  localparam logic [AGE_W-1:0] SCHED_AGE_CAP_RESET = 16'd160;
  localparam logic [CHIP_COUNT_W-1:0] THRESHOLD_RESET = 16'd16;
  localparam logic [SCRUB_PERIOD_W-1:0] SCRUB_PERIOD_RESET = 24'd128;
  localparam logic [ROW_W-1:0] SCRUB_LAST_RESET = '1;
  localparam logic [RH_COUNT_W-1:0] RH_LIMIT_RESET = 16'd512;
  localparam logic [RH_CLEAR_W-1:0] RH_CLEAR_PERIOD_RESET = 16'd8192;
  localparam logic [RAA_W-1:0] RAA_INITIAL_RESET = 10'd32;
  localparam logic [RAA_W-1:0] RAA_MAX_RESET = 10'd96;
  localparam logic [RAA_W-1:0] RAA_REF_DECREMENT_RESET = 10'd16;

  function automatic mch_sched_cfg_t sched_cfg_reset(int depth);
    return '{
        wr_high: (QIDX_W + 1)'(depth * 3 / 4),
        wr_low: (QIDX_W + 1)'(depth / 4),
        age_cap: SCHED_AGE_CAP_RESET
    };
  endfunction

  // Timing struct from the nCK registers in address order and tREFI
  function automatic mch_timing_cfg_t timing_cfg(input logic [NCK_W-1:0] nck[TIMING_NCK_REGS],
                                                input logic [REFI_W-1:0] refi);
    return '{
        t_cl: nck[0],
        t_cwl: nck[1],
        t_rcd: nck[2],
        t_rp: nck[3],
        t_ras: nck[4],
        t_rc: nck[5],
        t_rrd_s: nck[6],
        t_rrd_l: nck[7],
        t_faw: nck[8],
        t_ccd_s: nck[9],
        t_ccd_l: nck[10],
        t_ccd_l_wr: nck[11],
        t_wtr_s: nck[12],
        t_wtr_l: nck[13],
        t_rtw: nck[14],
        t_rtp: nck[15],
        t_wr: nck[16],
        t_mrd: nck[17],
        t_mrw: nck[18],
        t_rfc: nck[19],
        t_rfcsb: nck[20],
        t_refsbrd: nck[21],
        t_refi: refi
    };
  endfunction

endpackage
