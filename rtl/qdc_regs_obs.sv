// Interrupt, error log, patrol scrub and counter registers of the core-side register bank.
module qdc_regs_obs
  import qdc_pkg::*;
  import qdc_obs_pkg::*;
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

    // Interrupt sources
    input logic phy_fatal_i,
    input logic ue_event_i,
    input logic poisoned_fill_i,

    // Error log
    input  qdc_log_t                         log_regs_i,
    input  logic                             log_regs_ce_threshold_i,
    output qdc_log_clear_t                   regs_log_clear_o,
    output logic           [ECC_COUNT_W-1:0] regs_log_threshold_o,

    // Patrol scrub
    output qdc_scrub_cfg_t    regs_scrub_cfg_o,
    input  qdc_scrub_status_t scrub_regs_status_i,

    // Counters
    output logic                            regs_perf_clear_o,
    output qdc_perf_load_t                  regs_perf_load_o,
    input  logic           [APB_DATA_W-1:0] perf_regs_rdata_i,

    output logic irq_o
);

  // DECODE
  logic is_perf;
  logic read_only;
  logic wr_int_status;
  logic wr_int_enable;
  logic wr_ce_threshold;
  logic wr_log_clear;
  logic wr_scrub_ctrl;
  logic wr_scrub_interval;
  logic wr_scrub_pos;
  logic wr_perf_ctrl;
  logic is_counter;
  logic wr_perf_low;
  logic wr_perf_high;

  assign is_perf = perf_mapped(apb_regs_addr_i);
  assign is_counter = is_perf
      && (apb_regs_addr_i[PERF_INDEX_LSB+:PERF_INDEX_W] < PERF_INDEX_W'(NUM_PERF));

  always_comb begin
    hit_o     = 1'b1;
    read_only = 1'b0;
    unique case (apb_regs_addr_i)
      REG_INT_STATUS, REG_INT_ENABLE: ;
      REG_ECC_CE_THRESHOLD, REG_ECC_LOG_CLEAR, REG_PERF_CTRL: ;
      REG_ECC_CE_COUNT, REG_ECC_UE_COUNT, REG_ECC_CE_ADDR, REG_ECC_CE_INFO: read_only = 1'b1;
      REG_ECC_UE_ADDR, REG_ECC_UE_INFO: read_only = 1'b1;
      REG_SCRUB_CTRL, REG_SCRUB_INTERVAL, REG_SCRUB_POS: ;
      REG_SCRUB_PASSES: read_only = 1'b1;
      default: begin
        hit_o     = is_perf;
        read_only = is_perf && !is_counter;
      end
    endcase
  end

  assign write_error_o = hit_o && read_only;

  assign wr_int_status = write_i && (apb_regs_addr_i == REG_INT_STATUS);
  assign wr_int_enable = write_i && (apb_regs_addr_i == REG_INT_ENABLE);
  assign wr_ce_threshold = write_i && (apb_regs_addr_i == REG_ECC_CE_THRESHOLD);
  assign wr_log_clear = write_i && (apb_regs_addr_i == REG_ECC_LOG_CLEAR);
  assign wr_scrub_ctrl = write_i && (apb_regs_addr_i == REG_SCRUB_CTRL);
  assign wr_scrub_interval = write_i && (apb_regs_addr_i == REG_SCRUB_INTERVAL);
  assign wr_scrub_pos = write_i && (apb_regs_addr_i == REG_SCRUB_POS);
  assign wr_perf_ctrl = write_i && (apb_regs_addr_i == REG_PERF_CTRL);
  assign wr_perf_low = write_i && is_counter && !apb_regs_addr_i[PERF_HALF_BIT];
  assign wr_perf_high = write_i && is_counter && apb_regs_addr_i[PERF_HALF_BIT];

  // INTERRUPTS
  logic [NUM_INT-1:0] int_status_q;
  logic [NUM_INT-1:0] int_enable_q;
  logic [NUM_INT-1:0] int_event;
  logic               phy_fatal_q;
  logic               irq_q;

  always_comb begin
    int_event                    = '0;
    int_event[INT_UE]            = ue_event_i;
    int_event[INT_CE_THRESHOLD]  = log_regs_ce_threshold_i;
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
        int_status_q <= (int_status_q & ~apb_regs_wdata_i[NUM_INT-1:0]) | int_event;
      end else begin
        int_status_q <= int_status_q | int_event;
      end
      if (wr_int_enable) begin
        int_enable_q <= apb_regs_wdata_i[NUM_INT-1:0];
      end
    end
  end

  // ERROR LOG AND COUNTER CONTROL
  logic           [ECC_COUNT_W-1:0] ce_threshold_q;
  qdc_log_clear_t                   log_clear_q;
  logic                             perf_clear_q;
  // Reserved bits of the write data are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  log_clear_reg_t                   wdata_log_clear;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wdata_log_clear = log_clear_reg_t'(apb_regs_wdata_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ce_threshold_q <= '0;
      log_clear_q    <= '0;
      perf_clear_q   <= 1'b0;
    end else begin
      if (wr_ce_threshold) begin
        ce_threshold_q <= apb_regs_wdata_i[ECC_COUNT_W-1:0];
      end
      log_clear_q <= '{
          ce_count: wr_log_clear && wdata_log_clear.ce_count,
          ue_count: wr_log_clear && wdata_log_clear.ue_count,
          ce_log: wr_log_clear && wdata_log_clear.ce_log,
          ue_log: wr_log_clear && wdata_log_clear.ue_log
      };
      perf_clear_q <= wr_perf_ctrl && apb_regs_wdata_i[0];
    end
  end

  // COUNTER PRESET
  // A high-half write only stages bits [47:32]. The low-half write that follows
  // loads the counter with both halves and returns the staged half to zero.
  localparam int unsigned PRESET_HIGH_W = PERF_W - APB_DATA_W;

  logic           [PRESET_HIGH_W-1:0] preset_high_q;
  qdc_perf_load_t                     perf_load_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      preset_high_q <= '0;
      perf_load_q   <= '0;
    end else begin
      perf_load_q.valid <= wr_perf_low;
      if (wr_perf_high) begin
        preset_high_q <= apb_regs_wdata_i[PRESET_HIGH_W-1:0];
      end else if (wr_perf_low) begin
        preset_high_q <= '0;
      end
      if (wr_perf_low) begin
        perf_load_q.part  <= apb_regs_addr_i[PERF_PART_LSB+:PART_W];
        perf_load_q.index <= apb_regs_addr_i[PERF_INDEX_LSB+:PERF_INDEX_W];
        perf_load_q.value <= {preset_high_q, apb_regs_wdata_i};
      end
    end
  end

  // PATROL SCRUB
  // A SCRUB_POS write reaches the scrub unit as a one-cycle pulse with the
  // line, and SCRUB_POS reads back the unit's own position.
  logic                                       scrub_enable_q;
  logic                [SCRUB_INTERVAL_W-1:0] scrub_interval_q;
  logic                                       scrub_pos_write_q;
  logic                [     LINE_ADDR_W-1:0] scrub_pos_q;
  // Reserved bits of the write data are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  scrub_ctrl_reg_t                            wdata_scrub_ctrl;
  scrub_interval_reg_t                        wdata_scrub_interval;
  scrub_pos_reg_t                             wdata_scrub_pos;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wdata_scrub_ctrl = scrub_ctrl_reg_t'(apb_regs_wdata_i);
  assign wdata_scrub_interval = scrub_interval_reg_t'(apb_regs_wdata_i);
  assign wdata_scrub_pos = scrub_pos_reg_t'(apb_regs_wdata_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_enable_q    <= 1'b0;
      scrub_interval_q  <= '0;
      scrub_pos_write_q <= 1'b0;
      scrub_pos_q       <= '0;
    end else begin
      scrub_pos_write_q <= wr_scrub_pos;
      if (wr_scrub_ctrl) begin
        scrub_enable_q <= wdata_scrub_ctrl.enable;
      end
      if (wr_scrub_interval) begin
        scrub_interval_q <= wdata_scrub_interval.interval;
      end
      if (wr_scrub_pos) begin
        scrub_pos_q <= wdata_scrub_pos.line;
      end
    end
  end

  // READ DATA
  logic [APB_DATA_W-1:0] rdata;

  always_comb begin
    rdata = '0;
    unique case (apb_regs_addr_i)
      REG_INT_STATUS: rdata = APB_DATA_W'(int_status_q);
      REG_INT_ENABLE: rdata = APB_DATA_W'(int_enable_q);
      REG_ECC_CE_COUNT: rdata = APB_DATA_W'(log_regs_i.ce_count);
      REG_ECC_UE_COUNT: rdata = APB_DATA_W'(log_regs_i.ue_count);
      REG_ECC_CE_THRESHOLD: rdata = APB_DATA_W'(ce_threshold_q);
      REG_ECC_CE_ADDR: rdata = APB_DATA_W'(log_regs_i.ce_addr);
      REG_ECC_CE_INFO:
      rdata = ce_info_reg_t'{
          syndrome: log_regs_i.ce_syndrome,
          reserved_high: '0,
          device: log_regs_i.ce_device,
          reserved_low: '0,
          source: log_regs_i.ce_source,
          valid: log_regs_i.ce_valid
      };
      REG_ECC_UE_ADDR: rdata = APB_DATA_W'(log_regs_i.ue_addr);
      REG_ECC_UE_INFO:
      rdata = ue_info_reg_t'{
          syndrome: log_regs_i.ue_syndrome,
          reserved: '0,
          lost: log_regs_i.ue_lost,
          overflow: log_regs_i.ue_overflow,
          source: log_regs_i.ue_source,
          valid: log_regs_i.ue_valid
      };
      REG_SCRUB_CTRL: rdata = scrub_ctrl_reg_t'{reserved: '0, enable: scrub_enable_q};
      REG_SCRUB_INTERVAL:
      rdata = scrub_interval_reg_t'{reserved: '0, interval: scrub_interval_q};
      REG_SCRUB_POS: rdata = scrub_pos_reg_t'{reserved: '0, line: scrub_regs_status_i.pos};
      REG_SCRUB_PASSES:
      rdata = scrub_passes_reg_t'{reserved: '0, passes: scrub_regs_status_i.passes};
      default: begin
        if (is_perf) begin
          rdata = perf_regs_rdata_i;
        end
      end
    endcase
  end

  // OUTPUTS
  assign rdata_o = rdata;
  assign irq_o = irq_q;
  assign regs_log_clear_o = log_clear_q;
  assign regs_log_threshold_o = ce_threshold_q;
  assign regs_perf_clear_o = perf_clear_q;
  assign regs_perf_load_o = perf_load_q;
  assign regs_scrub_cfg_o = '{
          enable: scrub_enable_q,
          interval: scrub_interval_q,
          pos_write: scrub_pos_write_q,
          pos: scrub_pos_q
      };

endmodule
