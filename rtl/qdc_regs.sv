// Register file in the core clock domain, reached from APB through qdc_apb_slave.
module qdc_regs
  import qdc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,  // core reset, synchronized to clk_i
    input logic pclk_i,
    input logic prst_ni, // APB reset, raw

    // APB4
    input  logic                    psel_i,
    // Decisions use psel alone, because no response is given before the
    // access phase. Protection attributes are not checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [  APB_ADDR_W-1:0] paddr_i,
    input  logic [  APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_DATA_W/8-1:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [  APB_DATA_W-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,

    // Status and interrupt sources
    input logic init_done_i,
    input logic phy_fatal_i,
    input logic ue_event_i,
    // Corrected reads raise no interrupt until a CE threshold exists.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic ce_event_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic poisoned_fill_i,
    input logic acct_regs_window_end_i,

    output qdc_cfg_t      cfg_o,
    output qdc_part_cfg_t part_cfg_o[NUM_PART],
    output logic          irq_o
);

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
    logic [15:0] reserved;
    logic [15:0] rh_threshold;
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
    logic [7:0] act_limit;
    logic [5:0] reserve;
    logic [6:0] ceil_pct;
    logic [6:0] floor_pct;
    logic [3:0] weight;
  } part_cfg_reg_t;

  // LIMITS AND RESET VALUES
  localparam int unsigned WINDOW_LEN_MIN = 256;
  localparam int unsigned ACT_WINDOW_MIN = 16;
  localparam int unsigned CL_MIN = 32;
  localparam int unsigned CL_MAX = 80;
  localparam int unsigned CWL_MIN = 32;
  localparam int unsigned CWL_MAX = 72;
  localparam int unsigned RH_THRESHOLD_W = 16;
  localparam int unsigned RH_THRESHOLD_MIN = 1;
  localparam int unsigned RH_THRESHOLD_MAX = 16383;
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
      acct: '{window_len: 20'd20000, act_window: 20'd128, act_cost: 8'd8, pre_cost: 8'd8}
  };

  localparam qdc_part_cfg_t PART_CFG_RESET = '{
      weight: 4'd1,
      floor_pct: 7'd0,
      ceil_pct: 7'd100,
      reserve: 6'd0,
      act_limit: 8'd255
  };

  // RESETS AND CROSSING
  logic                  prst_sync_n;
  logic                  apb_regs_req;
  logic                  apb_regs_alive;
  logic                  apb_regs_write;
  logic [APB_ADDR_W-1:0] apb_regs_addr;
  logic [APB_DATA_W-1:0] apb_regs_wdata;
  logic                  regs_apb_core_up_q;
  logic                  regs_apb_ack_q;
  logic                  regs_apb_ready_q;
  logic                  regs_apb_down_q;
  logic                  regs_apb_need_low_q;
  logic [APB_DATA_W-1:0] regs_apb_rdata_q;
  logic                  regs_apb_err_q;

  qdc_reset_sync u_apb_reset_sync (
      .clk_i (pclk_i),
      .rst_ni(prst_ni),
      .rst_no(prst_sync_n)
  );

  qdc_apb_slave u_apb_slave (
      .pclk_i             (pclk_i),
      .prst_ni            (prst_sync_n),
      .psel_i             (psel_i),
      .pwrite_i           (pwrite_i),
      .paddr_i            (paddr_i),
      .pwdata_i           (pwdata_i),
      .pstrb_i            (pstrb_i),
      .prdata_o           (prdata_o),
      .pready_o           (pready_o),
      .pslverr_o          (pslverr_o),
      .apb_regs_req_o     (apb_regs_req),
      .apb_regs_alive_o   (apb_regs_alive),
      .apb_regs_write_o   (apb_regs_write),
      .apb_regs_addr_o    (apb_regs_addr),
      .apb_regs_wdata_o   (apb_regs_wdata),
      .regs_apb_core_up_i (regs_apb_core_up_q),
      .regs_apb_ack_i     (regs_apb_ack_q),
      .regs_apb_ready_i   (regs_apb_ready_q),
      .regs_apb_down_i    (regs_apb_down_q),
      .regs_apb_need_low_i(regs_apb_need_low_q),
      .regs_apb_rdata_i   (regs_apb_rdata_q),
      .regs_apb_err_i     (regs_apb_err_q)
  );

  // CORE HANDSHAKE
  localparam int unsigned HANDSHAKE_SYNC_W = 3;

  logic req_sync;
  logic alive_sync;
  logic sync_valid;
  logic access;

  // The constant bit marks when the synchronizer holds real samples again
  // after a core reset, so its reset zeros are never taken for a low alive.
  qdc_sync #(
      .WIDTH(HANDSHAKE_SYNC_W)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({apb_regs_req, apb_regs_alive, 1'b1}),
      .q_o   ({req_sync, alive_sync, sync_valid})
  );

  assign access = alive_sync && regs_apb_ready_q && !regs_apb_ack_q && req_sync;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_apb_core_up_q  <= 1'b0;
      regs_apb_need_low_q <= 1'b1;
      regs_apb_down_q     <= 1'b0;
      regs_apb_ready_q    <= 1'b0;
      regs_apb_ack_q      <= 1'b0;
    end else begin
      regs_apb_core_up_q <= 1'b1;
      if (sync_valid) begin
        regs_apb_down_q <= !alive_sync;
        if (!alive_sync) begin
          regs_apb_need_low_q <= 1'b0;
        end
      end
      if (!sync_valid || !alive_sync || regs_apb_need_low_q) begin
        regs_apb_ready_q <= 1'b0;
      end else if (!regs_apb_ready_q) begin
        regs_apb_ready_q <= !req_sync;
      end
      if (!alive_sync) begin
        regs_apb_ack_q <= 1'b0;
      end else if (access) begin
        regs_apb_ack_q <= 1'b1;
      end else if (!req_sync) begin
        regs_apb_ack_q <= 1'b0;
      end
    end
  end

  // DECODE
  qdc_cfg_t                   cfg_q;
  logic                       is_part_cfg;
  logic          [PART_W-1:0] part_index;
  logic                       mapped;
  logic                       read_only;
  logic                       locked;
  logic                       value_error;
  logic                       access_error;
  logic                       write;
  logic                       wr_ctrl;
  logic                       wr_int_status;
  logic                       wr_int_enable;
  logic                       wr_tim_act;
  logic                       wr_tim_cas;
  logic                       wr_tim_ccd;
  logic                       wr_tim_turn;
  logic                       wr_tim_misc;
  logic                       wr_tim_rfc;
  logic                       wr_tim_refi;
  logic                       wr_addr_map;
  logic                       wr_hash_bg01;
  logic                       wr_hash_bg2_ba0;
  logic                       wr_hash_ba1_rank;
  logic                       wr_sched_wm;
  logic                       wr_sched_page;
  logic                       wr_ref_cfg;
  logic                       wr_rh_cfg;
  logic                       wr_acct_window;
  logic                       wr_acct_act_window;
  logic                       wr_acct_cost;
  logic                       wr_part_commit;
  logic                       wr_part_cfg;
  tim_cas_reg_t               wdata_cas;
  logic [RH_THRESHOLD_W-1:0] wdata_threshold;
  // Reserved bits of the write data are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  addr_map_reg_t              wdata_map;
  sched_wm_reg_t              wdata_wm;
  /* verilator lint_on UNUSEDSIGNAL */

  assign is_part_cfg = (apb_regs_addr[APB_ADDR_W-1:PART_IDX_LSB+PART_W] ==
                        REG_PART_CFG0[APB_ADDR_W-1:PART_IDX_LSB+PART_W]) &&
                       (apb_regs_addr[PART_IDX_LSB-1:0] == '0);
  assign part_index = apb_regs_addr[PART_IDX_LSB+:PART_W];
  assign wdata_cas = tim_cas_reg_t'(apb_regs_wdata);
  assign wdata_threshold = apb_regs_wdata[RH_THRESHOLD_W-1:0];
  assign wdata_map = addr_map_reg_t'(apb_regs_wdata);
  assign wdata_wm = sched_wm_reg_t'(apb_regs_wdata);

  always_comb begin
    mapped    = 1'b1;
    read_only = 1'b0;
    locked    = 1'b0;
    unique case (apb_regs_addr)
      REG_CTRL, REG_INT_STATUS, REG_INT_ENABLE: ;
      REG_STATUS, REG_VERSION: read_only = 1'b1;
      REG_TIM_ACT, REG_TIM_CAS, REG_TIM_CCD, REG_TIM_TURN, REG_TIM_MISC, REG_TIM_RFC, REG_TIM_REFI:
      locked = cfg_q.enable;
      REG_ADDR_MAP, REG_HASH_BG01, REG_HASH_BG2_BA0, REG_HASH_BA1_RANK: locked = cfg_q.enable;
      REG_SCHED_WM, REG_SCHED_PAGE, REG_REF_CFG, REG_RH_CFG: ;
      REG_ACCT_WINDOW, REG_ACCT_ACT_WINDOW, REG_ACCT_COST, REG_PART_COMMIT: ;
      default: mapped = is_part_cfg;
    endcase
  end

  always_comb begin
    value_error = 1'b0;
    if (apb_regs_addr == REG_TIM_CAS) begin
      value_error = (wdata_cas.cl < TCK_W'(CL_MIN)) || (wdata_cas.cl > TCK_W'(CL_MAX)) ||
                    (wdata_cas.cwl < TCK_W'(CWL_MIN)) || (wdata_cas.cwl > TCK_W'(CWL_MAX));
    end else if (apb_regs_addr == REG_ADDR_MAP) begin
      value_error = (wdata_map.row_bits < 5'(ROW_BITS_MIN)) || (wdata_map.row_bits > 5'(ROW_W));
    end else if (apb_regs_addr == REG_RH_CFG) begin
      value_error = (wdata_threshold < RH_THRESHOLD_W'(RH_THRESHOLD_MIN)) ||
                    (wdata_threshold > RH_THRESHOLD_W'(RH_THRESHOLD_MAX));
    end else if (apb_regs_addr == REG_SCHED_WM) begin
      value_error = (wdata_wm.wm_high == '0) || (wdata_wm.wm_high > QCOUNT_W'(WQ_HOST)) ||
                    (wdata_wm.wm_low >= wdata_wm.wm_high) ||
                    (wdata_wm.min_wr_batch > wdata_wm.wm_high - wdata_wm.wm_low);
    end
  end

  // Accounting window lengths
  // The 20-bit fields cap both windows at 1,048,575, so only the lower bounds are checked.
  logic [19:0] wdata_length;
  logic        acct_value_error;

  assign wdata_length = apb_regs_wdata[19:0];
  assign acct_value_error = ((apb_regs_addr == REG_ACCT_WINDOW)
      && (wdata_length < 20'(WINDOW_LEN_MIN)))
      || ((apb_regs_addr == REG_ACCT_ACT_WINDOW) && (wdata_length < 20'(ACT_WINDOW_MIN)));

  assign access_error = !mapped
      || (apb_regs_write && (read_only || locked || value_error || acct_value_error));
  assign write = access && apb_regs_write && !access_error;

  assign wr_ctrl = write && (apb_regs_addr == REG_CTRL);
  assign wr_int_status = write && (apb_regs_addr == REG_INT_STATUS);
  assign wr_int_enable = write && (apb_regs_addr == REG_INT_ENABLE);
  assign wr_tim_act = write && (apb_regs_addr == REG_TIM_ACT);
  assign wr_tim_cas = write && (apb_regs_addr == REG_TIM_CAS);
  assign wr_tim_ccd = write && (apb_regs_addr == REG_TIM_CCD);
  assign wr_tim_turn = write && (apb_regs_addr == REG_TIM_TURN);
  assign wr_tim_misc = write && (apb_regs_addr == REG_TIM_MISC);
  assign wr_tim_rfc = write && (apb_regs_addr == REG_TIM_RFC);
  assign wr_tim_refi = write && (apb_regs_addr == REG_TIM_REFI);
  assign wr_addr_map = write && (apb_regs_addr == REG_ADDR_MAP);
  assign wr_hash_bg01 = write && (apb_regs_addr == REG_HASH_BG01);
  assign wr_hash_bg2_ba0 = write && (apb_regs_addr == REG_HASH_BG2_BA0);
  assign wr_hash_ba1_rank = write && (apb_regs_addr == REG_HASH_BA1_RANK);
  assign wr_sched_wm = write && (apb_regs_addr == REG_SCHED_WM);
  assign wr_sched_page = write && (apb_regs_addr == REG_SCHED_PAGE);
  assign wr_ref_cfg = write && (apb_regs_addr == REG_REF_CFG);
  assign wr_rh_cfg = write && (apb_regs_addr == REG_RH_CFG);
  assign wr_acct_window = write && (apb_regs_addr == REG_ACCT_WINDOW);
  assign wr_acct_act_window = write && (apb_regs_addr == REG_ACCT_ACT_WINDOW);
  assign wr_acct_cost = write && (apb_regs_addr == REG_ACCT_COST);
  assign wr_part_commit = write && (apb_regs_addr == REG_PART_COMMIT);
  assign wr_part_cfg = write && is_part_cfg;

  // CONFIGURATION
  // Reserved bits of the write data are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  ctrl_reg_t wdata_ctrl;
  tim_act_reg_t wdata_act;
  tim_ccd_reg_t wdata_ccd;
  tim_turn_reg_t wdata_turn;
  tim_misc_reg_t wdata_misc;
  tim_rfc_reg_t wdata_rfc;
  tim_refi_reg_t wdata_refi;
  hash_reg_t wdata_hash;
  sched_page_reg_t wdata_page;
  ref_cfg_reg_t wdata_ref;
  rh_cfg_reg_t wdata_rh;
  window_reg_t wdata_window;
  acct_cost_reg_t wdata_cost;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wdata_ctrl = ctrl_reg_t'(apb_regs_wdata);
  assign wdata_act = tim_act_reg_t'(apb_regs_wdata);
  assign wdata_ccd = tim_ccd_reg_t'(apb_regs_wdata);
  assign wdata_turn = tim_turn_reg_t'(apb_regs_wdata);
  assign wdata_misc = tim_misc_reg_t'(apb_regs_wdata);
  assign wdata_rfc = tim_rfc_reg_t'(apb_regs_wdata);
  assign wdata_refi = tim_refi_reg_t'(apb_regs_wdata);
  assign wdata_hash = hash_reg_t'(apb_regs_wdata);
  assign wdata_page = sched_page_reg_t'(apb_regs_wdata);
  assign wdata_ref = ref_cfg_reg_t'(apb_regs_wdata);
  assign wdata_rh = rh_cfg_reg_t'(apb_regs_wdata);
  assign wdata_window = window_reg_t'(apb_regs_wdata);
  assign wdata_cost = acct_cost_reg_t'(apb_regs_wdata);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= CFG_RESET;
    end else begin
      if (wr_ctrl) begin
        cfg_q.enable               <= wdata_ctrl.enable;
        cfg_q.sched.auto_precharge <= wdata_ctrl.auto_precharge;
        cfg_q.refresh.same_bank    <= wdata_ctrl.ref_same_bank;
        cfg_q.refresh.rfm_all_bank <= wdata_ctrl.rfm_all_bank;
      end
      if (wr_tim_act) begin
        cfg_q.tim.t_rc  <= wdata_act.t_rc;
        cfg_q.tim.t_ras <= wdata_act.t_ras;
        cfg_q.tim.t_rp  <= wdata_act.t_rp;
        cfg_q.tim.t_rcd <= wdata_act.t_rcd;
      end
      if (wr_tim_cas) begin
        cfg_q.tim.t_rtp <= wdata_cas.t_rtp;
        cfg_q.tim.t_wr  <= wdata_cas.t_wr;
        cfg_q.tim.cwl   <= wdata_cas.cwl;
        cfg_q.tim.cl    <= wdata_cas.cl;
      end
      if (wr_tim_ccd) begin
        cfg_q.tim.t_rrd_l <= wdata_ccd.t_rrd_l;
        cfg_q.tim.t_rrd_s <= wdata_ccd.t_rrd_s;
        cfg_q.tim.t_ccd_l <= wdata_ccd.t_ccd_l;
        cfg_q.tim.t_ccd_s <= wdata_ccd.t_ccd_s;
      end
      if (wr_tim_turn) begin
        cfg_q.tim.t_rtw   <= wdata_turn.t_rtw;
        cfg_q.tim.t_wtr_l <= wdata_turn.t_wtr_l;
        cfg_q.tim.t_wtr_s <= wdata_turn.t_wtr_s;
        cfg_q.tim.t_faw   <= wdata_turn.t_faw;
      end
      if (wr_tim_misc) begin
        cfg_q.tim.phy_rd_lat <= wdata_misc.phy_rd_lat;
        cfg_q.tim.t_ppd      <= wdata_misc.t_ppd;
        cfg_q.tim.t_rtrs     <= wdata_misc.t_rtrs;
      end
      if (wr_tim_rfc) begin
        cfg_q.tim.t_rfcsb <= wdata_rfc.t_rfcsb;
        cfg_q.tim.t_rfc   <= wdata_rfc.t_rfc;
      end
      if (wr_tim_refi) begin
        cfg_q.tim.t_refi <= wdata_refi.t_refi;
      end
      if (wr_addr_map) begin
        cfg_q.map.two_ranks <= wdata_map.two_ranks;
        cfg_q.map.row_bits  <= wdata_map.row_bits;
      end
      if (wr_hash_bg01) begin
        cfg_q.map.hash_bg1 <= wdata_hash.high;
        cfg_q.map.hash_bg0 <= wdata_hash.low;
      end
      if (wr_hash_bg2_ba0) begin
        cfg_q.map.hash_ba0 <= wdata_hash.high;
        cfg_q.map.hash_bg2 <= wdata_hash.low;
      end
      if (wr_hash_ba1_rank) begin
        cfg_q.map.hash_rank <= wdata_hash.high;
        cfg_q.map.hash_ba1  <= wdata_hash.low;
      end
      if (wr_sched_wm) begin
        cfg_q.sched.min_wr_batch <= wdata_wm.min_wr_batch;
        cfg_q.sched.wm_low       <= wdata_wm.wm_low;
        cfg_q.sched.wm_high      <= wdata_wm.wm_high;
      end
      if (wr_sched_page) begin
        cfg_q.sched.idle_timeout <= wdata_page.idle_timeout;
        cfg_q.sched.hit_cap      <= wdata_page.hit_cap;
      end
      if (wr_ref_cfg) begin
        cfg_q.refresh.pullin_max   <= wdata_ref.pullin_max;
        cfg_q.refresh.postpone_max <= wdata_ref.postpone_max;
      end
      if (wr_rh_cfg) begin
        cfg_q.refresh.rh_threshold <= wdata_rh.rh_threshold;
      end
      if (wr_acct_window) begin
        cfg_q.acct.window_len <= wdata_window.length;
      end
      if (wr_acct_act_window) begin
        cfg_q.acct.act_window <= wdata_window.length;
      end
      if (wr_acct_cost) begin
        cfg_q.acct.pre_cost <= wdata_cost.pre_cost;
        cfg_q.acct.act_cost <= wdata_cost.act_cost;
      end
    end
  end

  // PARTITIONS
  // The reserve sum follows each staged write, so a commit can be checked
  // against it without adding sixteen fields in one cycle.
  qdc_part_cfg_t                     part_staged_q    [NUM_PART];
  qdc_part_cfg_t                     part_active_q    [NUM_PART];
  part_cfg_reg_t                     wdata_part;
  logic          [RESERVE_SUM_W-1:0] reserve_sum_q;
  logic                              commit_pending_q;
  logic                              commit_refused_q;
  logic                              commit;
  logic                              commit_fits;

  assign wdata_part = part_cfg_reg_t'(apb_regs_wdata);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int part = 0; part < NUM_PART; part++) begin
        part_staged_q[part] <= PART_CFG_RESET;
      end
    end else if (wr_part_cfg) begin
      part_staged_q[part_index] <= '{
          weight: wdata_part.weight,
          floor_pct: wdata_part.floor_pct,
          ceil_pct: wdata_part.ceil_pct,
          reserve: wdata_part.reserve,
          act_limit: wdata_part.act_limit
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_sum_q <= '0;
    end else if (wr_part_cfg) begin
      reserve_sum_q <= reserve_sum_q - RESERVE_SUM_W'(part_staged_q[part_index].reserve) +
          RESERVE_SUM_W'(wdata_part.reserve);
    end
  end

  assign commit = commit_pending_q && acct_regs_window_end_i;
  assign commit_fits = reserve_sum_q <= RESERVE_SUM_W'(RESERVE_SUM_MAX);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_pending_q <= 1'b0;
      commit_refused_q <= 1'b0;
    end else begin
      if (wr_part_commit && apb_regs_wdata[0]) begin
        commit_pending_q <= 1'b1;
      end else if (commit) begin
        commit_pending_q <= 1'b0;
      end
      if (commit) begin
        commit_refused_q <= !commit_fits;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int part = 0; part < NUM_PART; part++) begin
        part_active_q[part] <= PART_CFG_RESET;
      end
    end else if (commit && commit_fits) begin
      part_active_q <= part_staged_q;
    end
  end

  // INTERRUPTS
  logic [NUM_INT-1:0] int_status_q;
  logic [NUM_INT-1:0] int_enable_q;
  logic [NUM_INT-1:0] int_event;
  logic               phy_fatal_q;
  logic               irq_q;

  always_comb begin
    int_event                    = '0;
    int_event[INT_UE]            = ue_event_i;
    int_event[INT_POISONED_FILL] = poisoned_fill_i;
    int_event[INT_PHY_FATAL]     = phy_fatal_i && !phy_fatal_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_status_q <= '0;
      int_enable_q <= '0;
      phy_fatal_q  <= 1'b0;
      irq_q        <= 1'b0;
    end else begin
      phy_fatal_q <= phy_fatal_i;
      irq_q       <= |(int_status_q & int_enable_q);
      if (wr_int_status) begin
        int_status_q <= (int_status_q & ~apb_regs_wdata[NUM_INT-1:0]) | int_event;
      end else begin
        int_status_q <= int_status_q | int_event;
      end
      if (wr_int_enable) begin
        int_enable_q <= apb_regs_wdata[NUM_INT-1:0];
      end
    end
  end

  // READ DATA
  logic          [APB_DATA_W-1:0] rdata;
  logic          [APB_DATA_W-1:0] status;
  qdc_part_cfg_t                  part_read;

  always_comb begin
    status                        = '0;
    status[STATUS_INIT_DONE]      = init_done_i;
    status[STATUS_PHY_FATAL]      = phy_fatal_i;
    status[STATUS_COMMIT_REFUSED] = commit_refused_q;
    status[STATUS_COMMIT_PENDING] = commit_pending_q;
  end

  assign part_read = part_staged_q[part_index];

  always_comb begin
    rdata = '0;
    unique case (apb_regs_addr)
      REG_CTRL:
      rdata = ctrl_reg_t'{
          reserved: '0,
          rfm_all_bank: cfg_q.refresh.rfm_all_bank,
          ref_same_bank: cfg_q.refresh.same_bank,
          auto_precharge: cfg_q.sched.auto_precharge,
          enable: cfg_q.enable
      };
      REG_STATUS: rdata = status;
      REG_VERSION: rdata = VERSION_VALUE;
      REG_INT_STATUS: rdata = APB_DATA_W'(int_status_q);
      REG_INT_ENABLE: rdata = APB_DATA_W'(int_enable_q);
      REG_TIM_ACT:
      rdata = tim_act_reg_t'{
          t_rc: cfg_q.tim.t_rc,
          t_ras: cfg_q.tim.t_ras,
          t_rp: cfg_q.tim.t_rp,
          t_rcd: cfg_q.tim.t_rcd
      };
      REG_TIM_CAS:
      rdata = tim_cas_reg_t'{
          t_rtp: cfg_q.tim.t_rtp,
          t_wr: cfg_q.tim.t_wr,
          cwl: cfg_q.tim.cwl,
          cl: cfg_q.tim.cl
      };
      REG_TIM_CCD:
      rdata = tim_ccd_reg_t'{
          t_rrd_l: cfg_q.tim.t_rrd_l,
          t_rrd_s: cfg_q.tim.t_rrd_s,
          t_ccd_l: cfg_q.tim.t_ccd_l,
          t_ccd_s: cfg_q.tim.t_ccd_s
      };
      REG_TIM_TURN:
      rdata = tim_turn_reg_t'{
          t_rtw: cfg_q.tim.t_rtw,
          t_wtr_l: cfg_q.tim.t_wtr_l,
          t_wtr_s: cfg_q.tim.t_wtr_s,
          t_faw: cfg_q.tim.t_faw
      };
      REG_TIM_MISC:
      rdata = tim_misc_reg_t'{
          reserved: '0,
          phy_rd_lat: cfg_q.tim.phy_rd_lat,
          t_ppd: cfg_q.tim.t_ppd,
          t_rtrs: cfg_q.tim.t_rtrs
      };
      REG_TIM_RFC:
      rdata = tim_rfc_reg_t'{
          reserved_high: '0,
          t_rfcsb: cfg_q.tim.t_rfcsb,
          reserved_low: '0,
          t_rfc: cfg_q.tim.t_rfc
      };
      REG_TIM_REFI: rdata = tim_refi_reg_t'{reserved: '0, t_refi: cfg_q.tim.t_refi};
      REG_ADDR_MAP:
      rdata = addr_map_reg_t'{
          reserved_high: '0,
          two_ranks: cfg_q.map.two_ranks,
          reserved_low: '0,
          row_bits: cfg_q.map.row_bits
      };
      REG_HASH_BG01: rdata = hash_reg_t'{high: cfg_q.map.hash_bg1, low: cfg_q.map.hash_bg0};
      REG_HASH_BG2_BA0: rdata = hash_reg_t'{high: cfg_q.map.hash_ba0, low: cfg_q.map.hash_bg2};
      REG_HASH_BA1_RANK: rdata = hash_reg_t'{high: cfg_q.map.hash_rank, low: cfg_q.map.hash_ba1};
      REG_SCHED_WM:
      rdata = sched_wm_reg_t'{
          reserved_high: '0,
          min_wr_batch: cfg_q.sched.min_wr_batch,
          reserved_mid: '0,
          wm_low: cfg_q.sched.wm_low,
          reserved_low: '0,
          wm_high: cfg_q.sched.wm_high
      };
      REG_SCHED_PAGE:
      rdata = sched_page_reg_t'{
          reserved_high: '0,
          idle_timeout: cfg_q.sched.idle_timeout,
          reserved_low: '0,
          hit_cap: cfg_q.sched.hit_cap
      };
      REG_REF_CFG:
      rdata = ref_cfg_reg_t'{
          reserved_high: '0,
          pullin_max: cfg_q.refresh.pullin_max,
          reserved_low: '0,
          postpone_max: cfg_q.refresh.postpone_max
      };
      REG_RH_CFG: rdata = rh_cfg_reg_t'{reserved: '0, rh_threshold: cfg_q.refresh.rh_threshold};
      REG_ACCT_WINDOW: rdata = window_reg_t'{reserved: '0, length: cfg_q.acct.window_len};
      REG_ACCT_ACT_WINDOW: rdata = window_reg_t'{reserved: '0, length: cfg_q.acct.act_window};
      REG_ACCT_COST:
      rdata = acct_cost_reg_t'{
          reserved: '0,
          pre_cost: cfg_q.acct.pre_cost,
          act_cost: cfg_q.acct.act_cost
      };
      REG_PART_COMMIT: rdata = APB_DATA_W'(commit_pending_q);
      default: begin
        if (is_part_cfg) begin
          rdata = part_cfg_reg_t'{
              act_limit: part_read.act_limit,
              reserve: part_read.reserve,
              ceil_pct: part_read.ceil_pct,
              floor_pct: part_read.floor_pct,
              weight: part_read.weight
          };
        end
      end
    endcase
  end

  // RESPONSE
  // Held from the ack rise until the next access, and not reset, so a core
  // reset cannot change it while the APB side samples it.
  always_ff @(posedge clk_i) begin
    if (access) begin
      regs_apb_err_q   <= access_error;
      regs_apb_rdata_q <= (apb_regs_write || access_error) ? '0 : rdata;
    end
  end

  // OUTPUTS
  assign cfg_o      = cfg_q;
  assign part_cfg_o = part_active_q;
  assign irq_o      = irq_q;

endmodule
