// Shared types, widths and register map of the DDR5 subchannel controller.
package qdc_pkg;

  // HOST PORT
  localparam int unsigned AXI_ID_W = 8;
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 512;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_USER_W = 4;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_OFFSET_W = 6;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // PARTITIONS
  localparam int unsigned NUM_PART = 16;
  localparam int unsigned PART_W = 4;

  // DRAM GEOMETRY
  localparam int unsigned NUM_RANK = 2;
  localparam int unsigned RANK_W = 1;
  localparam int unsigned NUM_BG = 8;
  localparam int unsigned BG_W = 3;
  localparam int unsigned NUM_BA = 4;
  localparam int unsigned BA_W = 2;
  localparam int unsigned BANKS_PER_RANK = NUM_BG * NUM_BA;
  localparam int unsigned NUM_BANK = NUM_RANK * BANKS_PER_RANK;
  localparam int unsigned BANK_W = RANK_W + BG_W + BA_W;
  localparam int unsigned ROW_W = 16;
  localparam int unsigned ROW_BITS_MIN = 10;
  localparam int unsigned COL_W = 7;  // line column; the DRAM column address is {col, 4'b0}
  localparam int unsigned DRAM_COL_W = 11;
  localparam int unsigned LINE_ADDR_W = RANK_W + ROW_W + BA_W + COL_W + BG_W;

  // CLOCKING
  localparam int unsigned SLOTS = 8;  // DRAM clocks per controller cycle
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned TCK_W = 8;  // most timing fields, DRAM clocks
  localparam int unsigned TRFC_W = 12;
  localparam int unsigned TREFI_W = 16;
  localparam int unsigned PHY_LAT_W = 4;

  // DATA BURST
  localparam int unsigned NUM_DEV = 10;  // x4 devices per rank, 8 data and 2 check
  localparam int unsigned NUM_DATA_DEV = 8;
  localparam int unsigned BEATS = 16;
  localparam int unsigned BEAT_W = 40;
  localparam int unsigned BURST_W = BEATS * BEAT_W;
  localparam int unsigned NUM_CW = 8;  // RS(10,8) codewords per line

  // QUEUES
  // QDC_REDUCED shrinks the queues and the return buffer for layout and
  // gate-level runs, which cannot take the full design. The last index of each
  // queue keeps its internal use at either size.
`ifdef QDC_REDUCED
  localparam int unsigned RQ_DEPTH = 16;
  localparam int unsigned RQ_IDX_W = 4;
  localparam int unsigned RQ_HOST = 12;  // indexes 0..11 for host reads
  localparam int unsigned WQ_DEPTH = 16;
  localparam int unsigned WQ_IDX_W = 4;
`else
  localparam int unsigned RQ_DEPTH = 64;
  localparam int unsigned RQ_IDX_W = 6;
  localparam int unsigned RQ_HOST = 60;  // indexes 0..59 for host reads
  localparam int unsigned WQ_DEPTH = 64;
  localparam int unsigned WQ_IDX_W = 6;
`endif
  localparam int unsigned RQ_INTERNAL = RQ_DEPTH - RQ_HOST;  // fills and scrub above the host reads
  localparam int unsigned WQ_HOST = WQ_DEPTH - 1;  // last entry held for scrub write-back
  localparam int unsigned WQ_SCRUB_IDX = WQ_DEPTH - 1;
  localparam int unsigned QCOUNT_W = 7;
  localparam int unsigned BFIFO_DEPTH = 16;

  // REGISTER BUS
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // PHY COMMAND CODES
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
    CMD_RFMSB = 4'd10
  } qdc_cmd_e;

  // COMMAND LANES
  localparam int unsigned NUM_LANE = 4;
  localparam int unsigned LANE_COL = 0;
  localparam int unsigned LANE_ROW0 = 1;
  localparam int unsigned LANE_ROW1 = 2;
  localparam int unsigned LANE_MAINT = 3;

  // DECODED LINE ADDRESS
  typedef struct packed {
    logic [RANK_W-1:0] rank;
    logic [BG_W-1:0]   bg;
    logic [BA_W-1:0]   ba;
    logic [ROW_W-1:0]  row;
    logic [COL_W-1:0]  col;
  } qdc_dram_addr_t;

  // Only the bank fields of the address are used.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BANK_W-1:0] bank_of(qdc_dram_addr_t addr);
    return {addr.rank, addr.bg, addr.ba};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // READ RETURN ROUTING
  typedef enum logic [1:0] {
    RTAG_HOST  = 2'd0,
    RTAG_FILL  = 2'd1,
    RTAG_SCRUB = 2'd2
  } qdc_rtag_kind_e;

  typedef struct packed {
    qdc_rtag_kind_e        kind;
    logic [RQ_IDX_W-1:0]   idx;  // read-queue index for host reads, write-queue index for fills
  } qdc_rd_tag_t;

  // FRONT END TO QUEUES
  typedef struct packed {
    logic                valid;
    logic [RQ_IDX_W-1:0] idx;
    logic [PART_W-1:0]   part;
    qdc_dram_addr_t      addr;
  } qdc_rd_install_t;

  typedef struct packed {
    logic                  valid;
    logic [PART_W-1:0]     part;
    qdc_dram_addr_t        addr;
    logic [AXI_STRB_W-1:0] strb;
    logic [AXI_DATA_W-1:0] data;
  } qdc_wr_install_t;

  typedef struct packed {
    logic              free_valid;   // entry freed after its WR
    logic [PART_W-1:0] free_part;
    logic              merge_valid;  // install merged, its reserved entry returns
    logic [PART_W-1:0] merge_part;
  } qdc_wq_release_t;

  // BETWEEN THE QUEUES
  typedef struct packed {
    logic                valid;
    logic [RQ_IDX_W-1:0] idx;
    logic                forwarded;  // served by the write queue, never scheduled
  } qdc_wq_lookup_t;

  typedef struct packed {
    logic                valid;
    logic [WQ_IDX_W-1:0] wq_idx;
    logic [PART_W-1:0]   part;
    qdc_dram_addr_t      addr;
  } qdc_fill_req_t;

  typedef struct packed {
    logic                valid;
    logic [WQ_IDX_W-1:0] wq_idx;
  } qdc_fill_abort_t;

  // QUEUE ENTRIES AS THE SCHEDULER SEES THEM
  typedef struct packed {
    logic              valid;  // needs a DRAM command now
    logic              hit;    // its row is open in its bank
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
    logic [COL_W-1:0]  col;
    logic [PART_W-1:0] part;
    qdc_rd_tag_t       tag;    // read queue only
  } qdc_sched_entry_t;

  // SCHEDULER PICKS
  typedef struct packed {
    logic              valid;
    logic              write;
    logic              ap;
    logic [RQ_IDX_W-1:0] idx;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
    logic [COL_W-1:0]  col;
    logic [PART_W-1:0] part;
    qdc_rd_tag_t       tag;
  } qdc_col_pick_t;

  typedef struct packed {
    logic              valid;
    logic              pre;    // 0 ACT, 1 PRE
    logic              write;  // queue of the entry behind the pick
    logic [RQ_IDX_W-1:0] idx;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
    logic [PART_W-1:0] part;
    logic              charged;  // forced by a request's miss
  } qdc_row_pick_t;

  typedef struct packed {
    logic              valid;
    qdc_cmd_e          cmd;  // PRE, PREAB, PRESB, REFAB, REFSB, RFMAB, RFMSB
    logic [RANK_W-1:0] rank;
    logic [BG_W-1:0]   bg;
    logic [BA_W-1:0]   ba;
  } qdc_maint_req_t;

  // ISSUED COMMANDS, ONE PER LANE, REGISTERED AT S3
  typedef struct packed {
    logic                 valid;
    logic [SLOT_W-1:0]    slot;
    qdc_cmd_e             cmd;
    logic                 ap;
    logic [RANK_W-1:0]    rank;
    logic [BG_W-1:0]      bg;
    logic [BA_W-1:0]      ba;
    logic [ROW_W-1:0]     row;
    logic [COL_W-1:0]     col;
    logic                 write;    // queue of the entry, for column and row lanes
    logic [RQ_IDX_W-1:0]  idx;
    logic [PART_W-1:0]    part;
    logic                 charged;
    qdc_rd_tag_t          tag;
  } qdc_issue_t;

  // BANK STATE FROM THE TIMING CHECKER, REGISTERED
  typedef struct packed {
    logic             open;
    logic [ROW_W-1:0] row;
    logic             act_ok;  // may take each command in the next cycle
    logic             pre_ok;
    logic             rd_ok;
    logic             wr_ok;
  } qdc_bank_state_t;

  // READ RETURN PATH
  typedef struct packed {
    logic              valid;
    qdc_rd_tag_t       tag;
    logic              phy_error;  // burst missing under a fatal PHY error
    logic [BURST_W-1:0] data;
  } qdc_burst_t;

  typedef struct packed {
    logic                  valid;
    qdc_rd_tag_t           tag;
    logic                  ce;
    logic                  ue;
    logic [3:0]            device;
    logic [15:0]           syndrome;  // {S2, S1} of the first codeword with a nonzero syndrome
    logic [AXI_DATA_W-1:0] data;
  } qdc_dec_out_t;

  typedef struct packed {
    logic                  valid;
    logic [RQ_IDX_W-1:0]   idx;
    logic                  err;
    logic [AXI_DATA_W-1:0] data;
  } qdc_fwd_t;

  typedef struct packed {
    logic                valid;
    logic [RQ_IDX_W-1:0] idx;
  } qdc_rd_cpl_t;

  // WRITE LAUNCH PATH
  typedef struct packed {
    logic                valid;
    logic [WQ_IDX_W-1:0] idx;
  } qdc_wdb_rd_t;

  typedef struct packed {
    logic                  valid;
    logic                  poison;
    logic [AXI_DATA_W-1:0] data;
  } qdc_wr_data_t;

  // CONFIGURATION
  typedef struct packed {
    logic [TCK_W-1:0]   t_rcd;
    logic [TCK_W-1:0]   t_rp;
    logic [TCK_W-1:0]   t_ras;
    logic [TCK_W-1:0]   t_rc;
    logic [TCK_W-1:0]   cl;
    logic [TCK_W-1:0]   cwl;
    logic [TCK_W-1:0]   t_wr;
    logic [TCK_W-1:0]   t_rtp;
    logic [TCK_W-1:0]   t_ccd_s;
    logic [TCK_W-1:0]   t_ccd_l;
    logic [TCK_W-1:0]   t_rrd_s;
    logic [TCK_W-1:0]   t_rrd_l;
    logic [TCK_W-1:0]   t_faw;
    logic [TCK_W-1:0]   t_wtr_s;
    logic [TCK_W-1:0]   t_wtr_l;
    logic [TCK_W-1:0]   t_rtw;
    logic [TCK_W-1:0]   t_rtrs;
    logic [TCK_W-1:0]   t_ppd;
    logic [PHY_LAT_W-1:0] phy_rd_lat;
    logic [TRFC_W-1:0]  t_rfc;
    logic [TRFC_W-1:0]  t_rfcsb;
    logic [TREFI_W-1:0] t_refi;
  } qdc_timing_cfg_t;

  typedef struct packed {
    logic [4:0]        row_bits;
    logic              two_ranks;
    logic [ROW_W-1:0]  hash_bg0;
    logic [ROW_W-1:0]  hash_bg1;
    logic [ROW_W-1:0]  hash_bg2;
    logic [ROW_W-1:0]  hash_ba0;
    logic [ROW_W-1:0]  hash_ba1;
    logic [ROW_W-1:0]  hash_rank;
  } qdc_map_cfg_t;

  typedef struct packed {
    logic [QCOUNT_W-1:0] wm_high;
    logic [QCOUNT_W-1:0] wm_low;
    logic [QCOUNT_W-1:0] min_wr_batch;
    logic [5:0]          hit_cap;
    logic [7:0]          idle_timeout;
    logic                auto_precharge;
  } qdc_sched_cfg_t;

  typedef struct packed {
    logic        same_bank;
    logic [2:0]  postpone_max;
    logic [2:0]  pullin_max;
    logic [15:0] rh_threshold;
    logic        rfm_all_bank;
  } qdc_ref_cfg_t;

  typedef struct packed {
    logic [19:0] window_len;
    logic [19:0] act_window;
    logic [7:0]  act_cost;
    logic [7:0]  pre_cost;
    logic [15:0] lag;  // units of 4096 in virtual time, 0 turns the hold off
  } qdc_acct_cfg_t;

  typedef struct packed {
    logic [3:0] weight;
    logic [6:0] floor_pct;
    logic [6:0] ceil_pct;
    logic [5:0] reserve;
    logic [7:0] act_limit;
  } qdc_part_cfg_t;

  typedef struct packed {
    logic            enable;
    qdc_timing_cfg_t tim;
    qdc_map_cfg_t    map;
    qdc_sched_cfg_t  sched;
    qdc_ref_cfg_t    refresh;
    qdc_acct_cfg_t   acct;
  } qdc_cfg_t;

  // PARTITION ORDER INTO THE SCHEDULER
  typedef struct packed {
    logic [NUM_PART-1:0][PART_W-1:0] order;  // order[0] is served first
    logic [NUM_PART-1:0]             urgent;
    logic [NUM_PART-1:0]             capped;
    logic [NUM_PART-1:0]             act_limited;
    logic [NUM_PART-1:0]             lag_held;  // ACT and PRE only on otherwise idle row lanes
    logic [NUM_PART-1:0]             lag_stopped;  // no ACT or PRE for host requests
  } qdc_part_order_t;

  // REGISTER OFFSETS (BYTES)
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_VERSION = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_INT_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_INT_ENABLE = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_TIM_ACT = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_TIM_CAS = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_TIM_CCD = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_TIM_TURN = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_TIM_MISC = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_TIM_RFC = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_TIM_REFI = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_ADDR_MAP = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_HASH_BG01 = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_HASH_BG2_BA0 = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_HASH_BA1_RANK = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_SCHED_WM = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_SCHED_PAGE = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_REF_CFG = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_RH_CFG = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_ACCT_LAG = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] REG_ACCT_WINDOW = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_ACCT_ACT_WINDOW = 12'h074;
  localparam logic [APB_ADDR_W-1:0] REG_ACCT_COST = 12'h078;
  localparam logic [APB_ADDR_W-1:0] REG_PART_COMMIT = 12'h07C;
  localparam logic [APB_ADDR_W-1:0] REG_PART_CFG0 = 12'h080;  // 16 words to 0x0BC

  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // STATUS BITS
  localparam int unsigned STATUS_INIT_DONE = 0;
  localparam int unsigned STATUS_PHY_FATAL = 1;
  localparam int unsigned STATUS_COMMIT_REFUSED = 2;
  localparam int unsigned STATUS_COMMIT_PENDING = 3;

  // INTERRUPT SOURCES
  localparam int unsigned NUM_INT = 4;
  localparam int unsigned INT_UE = 0;
  localparam int unsigned INT_CE_THRESHOLD = 1;
  localparam int unsigned INT_POISONED_FILL = 2;
  localparam int unsigned INT_PHY_FATAL = 3;

  // POISON PATTERN ON THE CHECK SYMBOLS OF EVERY CODEWORD
  localparam logic [7:0] POISON_P0 = 8'h01;  // device 8, coefficient x^1
  localparam logic [7:0] POISON_P1 = 8'h02;  // device 9, coefficient x^0

endpackage
