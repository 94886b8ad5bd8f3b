// Configuration, control and status registers of the core-side register bank.
module qdc_regs_cfg
  import qdc_pkg::*;
  import qdc_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Decoded access
    input  logic                  write_i,           // a legal write in this cycle
    input  logic [APB_ADDR_W-1:0] apb_regs_addr_i,
    input  logic [APB_DATA_W-1:0] apb_regs_wdata_i,
    output logic                  hit_o,
    output logic                  write_error_o,
    output logic [APB_DATA_W-1:0] rdata_o,

    input logic init_done_i,
    input logic phy_fatal_i,
    input logic acct_regs_window_end_i,

    output qdc_cfg_t      cfg_o,
    output qdc_part_cfg_t part_cfg_o[NUM_PART]
);

  // DECODE
  qdc_cfg_t                           cfg_q;
  logic                               is_part_cfg;
  logic          [        PART_W-1:0] part_index;
  logic                               read_only;
  logic                               locked;
  logic                               value_error;
  logic                               part_value_error;
  logic                               wr_ctrl;
  logic                               wr_tim_act;
  logic                               wr_tim_cas;
  logic                               wr_tim_ccd;
  logic                               wr_tim_turn;
  logic                               wr_tim_misc;
  logic                               wr_tim_rfc;
  logic                               wr_tim_refi;
  logic                               wr_addr_map;
  logic                               wr_hash_bg01;
  logic                               wr_hash_bg2_ba0;
  logic                               wr_hash_ba1_rank;
  logic                               wr_sched_wm;
  logic                               wr_sched_page;
  logic                               wr_ref_cfg;
  logic                               wr_rh_cfg;
  logic                               wr_acct_window;
  logic                               wr_acct_act_window;
  logic                               wr_acct_cost;
  logic                               wr_acct_lag;
  logic                               wr_part_commit;
  logic                               wr_part_cfg;
  tim_cas_reg_t                       wdata_cas;
  logic          [RH_THRESHOLD_W-1:0] wdata_threshold;
  // Reserved bits of the write data are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  addr_map_reg_t                      wdata_map;
  sched_wm_reg_t                      wdata_wm;
  /* verilator lint_on UNUSEDSIGNAL */

  assign is_part_cfg = (apb_regs_addr_i[APB_ADDR_W-1:PART_IDX_LSB+PART_W] ==
                        REG_PART_CFG0[APB_ADDR_W-1:PART_IDX_LSB+PART_W]) &&
                       (apb_regs_addr_i[PART_IDX_LSB-1:0] == '0);
  assign part_index = apb_regs_addr_i[PART_IDX_LSB+:PART_W];
  assign wdata_cas = tim_cas_reg_t'(apb_regs_wdata_i);
  assign wdata_threshold = apb_regs_wdata_i[RH_THRESHOLD_W-1:0];
  assign wdata_map = addr_map_reg_t'(apb_regs_wdata_i);
  assign wdata_wm = sched_wm_reg_t'(apb_regs_wdata_i);

  always_comb begin
    hit_o     = 1'b1;
    read_only = 1'b0;
    locked    = 1'b0;
    unique case (apb_regs_addr_i)
      REG_CTRL: ;
      REG_STATUS, REG_VERSION: read_only = 1'b1;
      REG_TIM_ACT, REG_TIM_CAS, REG_TIM_CCD, REG_TIM_TURN, REG_TIM_MISC, REG_TIM_RFC, REG_TIM_REFI:
      locked = cfg_q.enable || init_done_i;
      REG_ADDR_MAP, REG_HASH_BG01, REG_HASH_BG2_BA0, REG_HASH_BA1_RANK:
      locked = cfg_q.enable || init_done_i;
      REG_RH_CFG: locked = cfg_q.enable || init_done_i;
      REG_SCHED_WM, REG_SCHED_PAGE, REG_REF_CFG: ;
      REG_ACCT_WINDOW, REG_ACCT_ACT_WINDOW, REG_ACCT_COST, REG_ACCT_LAG, REG_PART_COMMIT: ;
      default: hit_o = is_part_cfg;
    endcase
  end

  always_comb begin
    value_error = 1'b0;
    if (apb_regs_addr_i == REG_TIM_CAS) begin
      value_error = (wdata_cas.cl < TCK_W'(CL_MIN)) || (wdata_cas.cl > TCK_W'(CL_MAX)) ||
                    (wdata_cas.cwl < TCK_W'(CWL_MIN)) || (wdata_cas.cwl > TCK_W'(CWL_MAX));
    end else if (apb_regs_addr_i == REG_ADDR_MAP) begin
      value_error = (wdata_map.row_bits < 5'(ROW_BITS_MIN)) || (wdata_map.row_bits > 5'(ROW_W));
    end else if (apb_regs_addr_i == REG_RH_CFG) begin
      // The 14-bit field caps the threshold at 16,383, so only the lower bound is checked.
      value_error = wdata_threshold < RH_THRESHOLD_W'(RH_THRESHOLD_MIN);
    end else if (apb_regs_addr_i == REG_SCHED_WM) begin
      value_error = (wdata_wm.wm_high == '0) || (wdata_wm.wm_high > QCOUNT_W'(WQ_HOST)) ||
                    (wdata_wm.wm_low >= wdata_wm.wm_high) ||
                    (wdata_wm.min_wr_batch > wdata_wm.wm_high - wdata_wm.wm_low);
    end
  end

  // Accounting window lengths
  // The 20-bit fields cap both windows at 1,048,575, so only the lower bounds are checked.
  logic [19:0] wdata_length;
  logic        acct_value_error;

  assign wdata_length = apb_regs_wdata_i[19:0];
  assign acct_value_error = ((apb_regs_addr_i == REG_ACCT_WINDOW)
      && (wdata_length < 20'(WINDOW_LEN_MIN)))
      || ((apb_regs_addr_i == REG_ACCT_ACT_WINDOW) && (wdata_length < 20'(ACT_WINDOW_MIN)));

  assign write_error_o = hit_o
      && (read_only || locked || value_error || acct_value_error || part_value_error);

  assign wr_ctrl = write_i && (apb_regs_addr_i == REG_CTRL);
  assign wr_tim_act = write_i && (apb_regs_addr_i == REG_TIM_ACT);
  assign wr_tim_cas = write_i && (apb_regs_addr_i == REG_TIM_CAS);
  assign wr_tim_ccd = write_i && (apb_regs_addr_i == REG_TIM_CCD);
  assign wr_tim_turn = write_i && (apb_regs_addr_i == REG_TIM_TURN);
  assign wr_tim_misc = write_i && (apb_regs_addr_i == REG_TIM_MISC);
  assign wr_tim_rfc = write_i && (apb_regs_addr_i == REG_TIM_RFC);
  assign wr_tim_refi = write_i && (apb_regs_addr_i == REG_TIM_REFI);
  assign wr_addr_map = write_i && (apb_regs_addr_i == REG_ADDR_MAP);
  assign wr_hash_bg01 = write_i && (apb_regs_addr_i == REG_HASH_BG01);
  assign wr_hash_bg2_ba0 = write_i && (apb_regs_addr_i == REG_HASH_BG2_BA0);
  assign wr_hash_ba1_rank = write_i && (apb_regs_addr_i == REG_HASH_BA1_RANK);
  assign wr_sched_wm = write_i && (apb_regs_addr_i == REG_SCHED_WM);
  assign wr_sched_page = write_i && (apb_regs_addr_i == REG_SCHED_PAGE);
  assign wr_ref_cfg = write_i && (apb_regs_addr_i == REG_REF_CFG);
  assign wr_rh_cfg = write_i && (apb_regs_addr_i == REG_RH_CFG);
  assign wr_acct_window = write_i && (apb_regs_addr_i == REG_ACCT_WINDOW);
  assign wr_acct_act_window = write_i && (apb_regs_addr_i == REG_ACCT_ACT_WINDOW);
  assign wr_acct_cost = write_i && (apb_regs_addr_i == REG_ACCT_COST);
  assign wr_acct_lag = write_i && (apb_regs_addr_i == REG_ACCT_LAG);
  assign wr_part_commit = write_i && (apb_regs_addr_i == REG_PART_COMMIT);
  assign wr_part_cfg = write_i && is_part_cfg;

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
  window_reg_t wdata_window;
  acct_cost_reg_t wdata_cost;
  acct_lag_reg_t wdata_lag;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wdata_ctrl = ctrl_reg_t'(apb_regs_wdata_i);
  assign wdata_act = tim_act_reg_t'(apb_regs_wdata_i);
  assign wdata_ccd = tim_ccd_reg_t'(apb_regs_wdata_i);
  assign wdata_turn = tim_turn_reg_t'(apb_regs_wdata_i);
  assign wdata_misc = tim_misc_reg_t'(apb_regs_wdata_i);
  assign wdata_rfc = tim_rfc_reg_t'(apb_regs_wdata_i);
  assign wdata_refi = tim_refi_reg_t'(apb_regs_wdata_i);
  assign wdata_hash = hash_reg_t'(apb_regs_wdata_i);
  assign wdata_page = sched_page_reg_t'(apb_regs_wdata_i);
  assign wdata_ref = ref_cfg_reg_t'(apb_regs_wdata_i);
  assign wdata_window = window_reg_t'(apb_regs_wdata_i);
  assign wdata_cost = acct_cost_reg_t'(apb_regs_wdata_i);
  assign wdata_lag = acct_lag_reg_t'(apb_regs_wdata_i);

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
        cfg_q.refresh.rh_threshold <= $bits(cfg_q.refresh.rh_threshold)'(wdata_threshold);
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
      if (wr_acct_lag) begin
        cfg_q.acct.lag <= wdata_lag.lag;
      end
    end
  end

  // PARTITIONS
  // The reserve sum and the floor check follow each staged write, so a commit can be checked
  // against them without adding sixteen fields in one cycle.
  qdc_part_cfg_t                     part_staged_q      [NUM_PART];
  qdc_part_cfg_t                     part_active_q      [NUM_PART];
  part_cfg_reg_t                     wdata_part;
  logic          [RESERVE_SUM_W-1:0] reserve_sum_q;
  logic          [     NUM_PART-1:0] floor_above_ceil_q;
  logic                              commit_pending_q;
  logic                              commit_refused_q;
  logic                              commit;
  logic                              commit_fits;

  assign wdata_part = part_cfg_reg_t'(apb_regs_wdata_i);

  // A ceiling or ACT limit of zero would hold the partition from a window's first cycle, so
  // both fields start at 1.
  assign part_value_error = is_part_cfg
      && ((wdata_part.ceil_pct == '0) || (wdata_part.act_limit == '0));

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_above_ceil_q <= '0;
    end else if (wr_part_cfg) begin
      floor_above_ceil_q[part_index] <= wdata_part.floor_pct > wdata_part.ceil_pct;
    end
  end

  assign commit = commit_pending_q && acct_regs_window_end_i;
  assign commit_fits = (reserve_sum_q <= RESERVE_SUM_W'(RESERVE_SUM_MAX)) && !(|floor_above_ceil_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_pending_q <= 1'b0;
      commit_refused_q <= 1'b0;
    end else begin
      if (wr_part_commit && apb_regs_wdata_i[0]) begin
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
    unique case (apb_regs_addr_i)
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
      REG_RH_CFG: rdata = rh_cfg_reg_t'{
          reserved: '0,
          rh_threshold: cfg_q.refresh.rh_threshold[RH_THRESHOLD_W-1:0]
      };
      REG_ACCT_WINDOW: rdata = window_reg_t'{reserved: '0, length: cfg_q.acct.window_len};
      REG_ACCT_ACT_WINDOW: rdata = window_reg_t'{reserved: '0, length: cfg_q.acct.act_window};
      REG_ACCT_COST:
      rdata = acct_cost_reg_t'{
          reserved: '0,
          pre_cost: cfg_q.acct.pre_cost,
          act_cost: cfg_q.acct.act_cost
      };
      REG_ACCT_LAG: rdata = acct_lag_reg_t'{reserved: '0, lag: cfg_q.acct.lag};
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

  // OUTPUTS
  assign rdata_o = rdata;
  assign cfg_o = cfg_q;
  assign part_cfg_o = part_active_q;

endmodule
