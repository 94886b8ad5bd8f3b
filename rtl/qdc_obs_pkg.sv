// Register map and types of the error log and the per-partition counters.
package qdc_obs_pkg;

  import qdc_pkg::*;

  // ERROR LOG OFFSETS
  localparam logic [APB_ADDR_W-1:0] REG_ECC_CE_COUNT = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_ECC_UE_COUNT = 12'h104;
  localparam logic [APB_ADDR_W-1:0] REG_ECC_CE_THRESHOLD = 12'h108;
  localparam logic [APB_ADDR_W-1:0] REG_ECC_LOG_CLEAR = 12'h10C;
  localparam logic [APB_ADDR_W-1:0] REG_ECC_CE_ADDR = 12'h110;
  localparam logic [APB_ADDR_W-1:0] REG_ECC_CE_INFO = 12'h114;
  localparam logic [APB_ADDR_W-1:0] REG_ECC_UE_ADDR = 12'h118;
  localparam logic [APB_ADDR_W-1:0] REG_ECC_UE_INFO = 12'h11C;

  // PATROL SCRUB OFFSETS
  localparam logic [APB_ADDR_W-1:0] REG_SCRUB_CTRL = 12'h120;
  localparam logic [APB_ADDR_W-1:0] REG_SCRUB_INTERVAL = 12'h124;
  localparam logic [APB_ADDR_W-1:0] REG_SCRUB_POS = 12'h128;
  localparam logic [APB_ADDR_W-1:0] REG_SCRUB_PASSES = 12'h12C;

  // COUNTER OFFSETS
  // Counter c of partition p has its low half at PERF_BASE + 64p + 8c and its
  // high half four bytes above.
  localparam logic [APB_ADDR_W-1:0] REG_PERF_CTRL = 12'h200;
  localparam logic [APB_ADDR_W-1:0] REG_PERF_BASE = 12'h400;
  localparam int unsigned PERF_HALF_BIT = 2;
  localparam int unsigned PERF_INDEX_LSB = 3;
  localparam int unsigned PERF_INDEX_W = 3;
  localparam int unsigned PERF_PART_LSB = PERF_INDEX_LSB + PERF_INDEX_W;
  localparam int unsigned PERF_WINDOW_LSB = PERF_PART_LSB + PART_W;

  // ERROR LOG
  localparam int unsigned ECC_COUNT_W = 16;
  localparam int unsigned DEVICE_W = 4;
  localparam int unsigned SYNDROME_W = 16;

  typedef struct packed {
    logic ce_count;
    logic ue_count;
    logic ce_log;
    logic ue_log;
  } qdc_log_clear_t;

  typedef struct packed {
    logic [ECC_COUNT_W-1:0] ce_count;
    logic [ECC_COUNT_W-1:0] ue_count;
    logic                   ce_valid;
    qdc_rtag_kind_e         ce_source;
    logic [DEVICE_W-1:0]    ce_device;
    logic [SYNDROME_W-1:0]  ce_syndrome;
    qdc_dram_addr_t         ce_addr;
    logic                   ue_valid;
    logic                   ue_overflow;
    logic                   ue_lost;      // burst missing under a fatal PHY error
    qdc_rtag_kind_e         ue_source;
    logic [SYNDROME_W-1:0]  ue_syndrome;
    qdc_dram_addr_t         ue_addr;
  } qdc_log_t;

  // PATROL SCRUB
  localparam int unsigned SCRUB_INTERVAL_W = 24;
  localparam int unsigned SCRUB_PASSES_W = 16;

  typedef struct packed {
    logic                        enable;
    logic [SCRUB_INTERVAL_W-1:0] interval;
    logic                        pos_write;  // one-cycle pulse
    logic [LINE_ADDR_W-1:0]      pos;
  } qdc_scrub_cfg_t;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0]    pos;
    logic [SCRUB_PASSES_W-1:0] passes;
  } qdc_scrub_status_t;

  // COUNTERS
  localparam int unsigned PERF_W = 48;
  localparam int unsigned NUM_PERF = 5;
  localparam int unsigned PERF_READS = 0;
  localparam int unsigned PERF_WRITES = 1;
  localparam int unsigned PERF_DRAM_TIME = 2;
  localparam int unsigned PERF_ACTS = 3;
  localparam int unsigned PERF_CAPPED = 4;
  localparam int unsigned PERF_MAX_RD_LAT = 5;  // a 16-bit maximum, not a counter
  localparam int unsigned NUM_PERF_WORDS = 6;
  localparam int unsigned RD_WR_COST = 8;  // DRAM clocks of one burst

  // MAXIMUM READ LATENCY
  localparam int unsigned RD_LAT_W = 16;

  typedef struct packed {
    logic                valid;
    logic [PART_W-1:0]   part;
    logic [RD_LAT_W-1:0] cycles;  // saturated at all ones
  } qdc_rd_lat_t;

  // The partition and half bits do not decide whether a counter exists.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic perf_mapped(logic [APB_ADDR_W-1:0] addr);
    return (addr[APB_ADDR_W-1:PERF_WINDOW_LSB] ==
            REG_PERF_BASE[APB_ADDR_W-1:PERF_WINDOW_LSB]) &&
           (addr[PERF_INDEX_LSB+:PERF_INDEX_W] < PERF_INDEX_W'(NUM_PERF_WORDS)) &&
           (addr[PERF_HALF_BIT-1:0] == '0);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
