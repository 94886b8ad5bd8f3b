// Register layouts, limits and reset values of the register file.
package qdc_regs_pkg;

  import qdc_pkg::*;
  import qdc_obs_pkg::*;

  // REGISTER LAYOUTS
  typedef struct packed {
    logic [APB_DATA_W-5:0] reserved;
    logic                  rfm_all_bank;
    logic                  ref_same_bank;
    logic                  auto_precharge;
    logic                  enable;
  } ctrl_reg_t;

  typedef struct packed {
    logic [TCK_W-1:0] t_rc;
    logic [TCK_W-1:0] t_ras;
    logic [TCK_W-1:0] t_rp;
    logic [TCK_W-1:0] t_rcd;
  } tim_act_reg_t;

  typedef struct packed {
    logic [TCK_W-1:0] t_rtp;
    logic [TCK_W-1:0] t_wr;
    logic [TCK_W-1:0] cwl;
    logic [TCK_W-1:0] cl;
  } tim_cas_reg_t;

  typedef struct packed {
    logic [TCK_W-1:0] t_rrd_l;
    logic [TCK_W-1:0] t_rrd_s;
    logic [TCK_W-1:0] t_ccd_l;
    logic [TCK_W-1:0] t_ccd_s;
  } tim_ccd_reg_t;

  typedef struct packed {
    logic [TCK_W-1:0] t_rtw;
    logic [TCK_W-1:0] t_wtr_l;
    logic [TCK_W-1:0] t_wtr_s;
    logic [TCK_W-1:0] t_faw;
  } tim_turn_reg_t;

  typedef struct packed {
    logic [11:0]          reserved;
    logic [PHY_LAT_W-1:0] phy_rd_lat;
    logic [TCK_W-1:0]     t_ppd;
    logic [TCK_W-1:0]     t_rtrs;
  } tim_misc_reg_t;

  typedef struct packed {
    logic [3:0]        reserved_high;
    logic [TRFC_W-1:0] t_rfcsb;
    logic [3:0]        reserved_low;
    logic [TRFC_W-1:0] t_rfc;
  } tim_rfc_reg_t;

  typedef struct packed {
    logic [15:0]        reserved;
    logic [TREFI_W-1:0] t_refi;
  } tim_refi_reg_t;

  typedef struct packed {
    logic [22:0] reserved_high;
    logic        two_ranks;
    logic [2:0]  reserved_low;
    logic [4:0]  row_bits;
  } addr_map_reg_t;

  typedef struct packed {
    logic [ROW_W-1:0] high;
    logic [ROW_W-1:0] low;
  } hash_reg_t;

  typedef struct packed {
    logic [8:0]          reserved_high;
    logic [QCOUNT_W-1:0] min_wr_batch;
    logic                reserved_mid;
    logic [QCOUNT_W-1:0] wm_low;
    logic                reserved_low;
    logic [QCOUNT_W-1:0] wm_high;
  } sched_wm_reg_t;

  typedef struct packed {
    logic [15:0] reserved_high;
    logic [7:0]  idle_timeout;
    logic [1:0]  reserved_low;
    logic [5:0]  hit_cap;
  } sched_page_reg_t;

  typedef struct packed {
    logic [24:0] reserved_high;
    logic [2:0]  pullin_max;
    logic        reserved_low;
    logic [2:0]  postpone_max;
  } ref_cfg_reg_t;

  typedef struct packed {
    logic [17:0] reserved;
    logic [13:0] rh_threshold;
  } rh_cfg_reg_t;

  typedef struct packed {
    logic [11:0] reserved;
    logic [19:0] length;
  } window_reg_t;

  typedef struct packed {
    logic [15:0] reserved;
    logic [7:0]  pre_cost;
    logic [7:0]  act_cost;
  } acct_cost_reg_t;

  typedef struct packed {
    logic [15:0] reserved;
    logic [15:0] lag;
  } acct_lag_reg_t;

  typedef struct packed {
    logic [7:0] act_limit;
    logic [5:0] reserve;
    logic [6:0] ceil_pct;
    logic [6:0] floor_pct;
    logic [3:0] weight;
  } part_cfg_reg_t;

  typedef struct packed {
    logic [SYNDROME_W-1:0] syndrome;
    logic [7:0]            reserved_high;
    logic [DEVICE_W-1:0]   device;
    logic                  reserved_low;
    qdc_rtag_kind_e        source;
    logic                  valid;
  } ce_info_reg_t;

  typedef struct packed {
    logic [SYNDROME_W-1:0] syndrome;
    logic [10:0]           reserved;
    logic                  lost;
    logic                  overflow;
    qdc_rtag_kind_e        source;
    logic                  valid;
  } ue_info_reg_t;

  typedef struct packed {
    logic [APB_DATA_W-$bits(qdc_log_clear_t)-1:0] reserved;
    logic                                         ue_log;
    logic                                         ce_log;
    logic                                         ue_count;
    logic                                         ce_count;
  } log_clear_reg_t;

  typedef struct packed {
    logic [APB_DATA_W-2:0] reserved;
    logic                  enable;
  } scrub_ctrl_reg_t;

  typedef struct packed {
    logic [APB_DATA_W-SCRUB_INTERVAL_W-1:0] reserved;
    logic [SCRUB_INTERVAL_W-1:0]            interval;
  } scrub_interval_reg_t;

  typedef struct packed {
    logic [APB_DATA_W-LINE_ADDR_W-1:0] reserved;
    logic [LINE_ADDR_W-1:0]            line;
  } scrub_pos_reg_t;

  typedef struct packed {
    logic [APB_DATA_W-SCRUB_PASSES_W-1:0] reserved;
    logic [SCRUB_PASSES_W-1:0]            passes;
  } scrub_passes_reg_t;

  // COUNTER PRESET
  // A low-half write of counter c of partition p loads the whole counter in one cycle.
  typedef struct packed {
    logic                    valid;
    logic [PART_W-1:0]       part;
    logic [PERF_INDEX_W-1:0] index;
    logic [PERF_W-1:0]       value;
  } qdc_perf_load_t;

  // LIMITS AND RESET VALUES
  localparam int unsigned WINDOW_LEN_MIN = 256;
  localparam int unsigned ACT_WINDOW_MIN = 16;
  localparam int unsigned CL_MIN = 32;
  localparam int unsigned CL_MAX = 80;
  localparam int unsigned CWL_MIN = 32;
  localparam int unsigned CWL_MAX = 72;
  localparam int unsigned RH_THRESHOLD_W = 14;
  localparam int unsigned RH_THRESHOLD_MIN = 2;
  localparam int unsigned RESERVE_SUM_MAX = RQ_HOST;
  localparam int unsigned RESERVE_SUM_W = $clog2(NUM_PART * 64);
  localparam int unsigned PART_IDX_LSB = 2;

  localparam qdc_cfg_t CFG_RESET = '{
      enable: 1'b0,
      tim: '{
          t_rcd: 8'd42,
          t_rp: 8'd42,
          t_ras: 8'd84,
          t_rc: 8'd126,
          cl: 8'd42,
          cwl: 8'd40,
          t_wr: 8'd78,
          t_rtp: 8'd20,
          t_ccd_s: 8'd8,
          t_ccd_l: 8'd13,
          t_rrd_s: 8'd8,
          t_rrd_l: 8'd13,
          t_faw: 8'd32,
          t_wtr_s: 8'd7,
          t_wtr_l: 8'd26,
          t_rtw: 8'd14,
          t_rtrs: 8'd2,
          t_ppd: 8'd2,
          phy_rd_lat: 4'd2,
          t_rfc: 12'd767,
          t_rfcsb: 12'd338,
          t_refi: 16'd10140
      },
      map: '{
          row_bits: 5'd16,
          two_ranks: 1'b1,
          hash_bg0: '0,
          hash_bg1: '0,
          hash_bg2: '0,
          hash_ba0: '0,
          hash_ba1: '0,
          hash_rank: '0
      },
      sched: '{
          wm_high: 7'd40,
          wm_low: 7'd16,
          min_wr_batch: 7'd8,
          hit_cap: 6'd16,
          idle_timeout: 8'd32,
          auto_precharge: 1'b0
      },
      refresh: '{
          same_bank: 1'b0,
          postpone_max: 3'd4,
          pullin_max: 3'd0,
          rh_threshold: 16'd4096,
          rfm_all_bank: 1'b0
      },
      acct: '{
          window_len: 20'd20000,
          act_window: 20'd128,
          act_cost: 8'd8,
          pre_cost: 8'd8,
          lag: 16'd512
      }
  };

  localparam qdc_part_cfg_t PART_CFG_RESET = '{
      weight: 4'd1,
      floor_pct: 7'd0,
      ceil_pct: 7'd100,
      reserve: 6'd0,
      act_limit: 8'd255
  };

endpackage
