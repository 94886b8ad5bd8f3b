// Assertions for the per-partition counters.
// Checkers take whole structs and read only the fields their properties need.
/* verilator lint_off UNUSEDSIGNAL */
module qdc_perf_counters_checker
  import qdc_pkg::*;
  import qdc_obs_pkg::*;
  import qdc_regs_pkg::*;
(
    input logic                                                      clk_i,
    input logic                                                      rst_ni,
    input logic                                                      regs_perf_clear_i,
    input qdc_perf_load_t                                            regs_perf_load_i,
    input logic           [APB_ADDR_W-1:0]                           regs_perf_addr_i,
    input logic                                                      regs_perf_sample_i,
    input logic                                                      regs_perf_read_low_i,
    input logic           [  NUM_PART-1:0][NUM_PERF-1:0][PERF_W-1:0] count_q,
    input logic           [  NUM_PART-1:0][NUM_PERF-1:0][PERF_W-1:0] increment,
    input logic           [    PERF_W-1:0]                           select_q,
    input qdc_rd_lat_t                                               rb_perf_rd_lat_i,
    input logic           [  NUM_PART-1:0][RD_LAT_W-1:0]             max_rd_lat_q
);

  // START OF CHECKS
  // Checks start after the first clock edge in reset, because every variable
  // starts from a random value.
  logic checks_on;

  initial checks_on = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_on <= 1'b1;
    end
  end

  // Three lanes of 8 + 255 + 255 DRAM clocks at most
  localparam int unsigned CHARGE_MAX = 8 + 2 * 255;

  // COUNTS
  logic [NUM_PART-1:0][NUM_PERF-1:0] loaded;

  always_comb begin
    for (int unsigned part = 0; part < NUM_PART; part++) begin
      for (int unsigned index = 0; index < NUM_PERF; index++) begin
        loaded[part][index] = regs_perf_load_i.valid && (regs_perf_load_i.part == PART_W'(part))
            && (regs_perf_load_i.index == PERF_INDEX_W'(index));
      end
    end
  end

  for (genvar part = 0; part < NUM_PART; part++) begin : g_part
    for (genvar index = 0; index < NUM_PERF; index++) begin : g_index
      a_counts_increment :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
        (!regs_perf_clear_i && !loaded[part][index]) |=> count_q[part][index] ==
            $past(
          count_q[part][index]
      ) + $past(
          increment[part][index]
      ));

      a_preset_adds_its_cycle :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
        (!regs_perf_clear_i && loaded[part][index]) |=> count_q[part][index] ==
            $past(
          regs_perf_load_i.value
      ) + $past(
          increment[part][index]
      ));
    end

    a_charge_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      increment[part][PERF_DRAM_TIME] <= PERF_W'(CHARGE_MAX));

    a_event_counts_small :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      (increment[part][PERF_READS] <= 1) && (increment[part][PERF_WRITES] <= 1) &&
          (increment[part][PERF_ACTS] <= 2) && (increment[part][PERF_CAPPED] <= 1));
  end

  a_preset_names_a_counter :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    regs_perf_load_i.valid |-> regs_perf_load_i.index < PERF_INDEX_W'(NUM_PERF));

  a_preset_apart_from_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !(regs_perf_load_i.valid && regs_perf_clear_i));

  a_clear_zeroes :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    regs_perf_clear_i |=> count_q == '0 && max_rd_lat_q == '0);

  // MAXIMUM READ LATENCY
  // The expected maximum is kept in flops of the checker's own.
  /* verilator lint_off SYNCASYNCNET */
  logic [NUM_PART-1:0][RD_LAT_W-1:0] max_expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      max_expected_q <= '0;
    end else begin
      for (int unsigned part = 0; part < NUM_PART; part++) begin
        if (regs_perf_clear_i) begin
          max_expected_q[part] <= '0;
        end else if (rb_perf_rd_lat_i.valid && rb_perf_rd_lat_i.part == PART_W'(part) &&
                     rb_perf_rd_lat_i.cycles > max_expected_q[part]) begin
          max_expected_q[part] <= rb_perf_rd_lat_i.cycles;
        end
      end
    end
  end
  /* verilator lint_on SYNCASYNCNET */

  a_max_keeps_largest :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    max_rd_lat_q == max_expected_q);

  // READ SELECT
  // The offset is sampled only while it is steady, and a low-half read comes
  // the cycle after a sample, so the sampled counter is the one addressed.
  a_offset_steady_when_sampled :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    regs_perf_sample_i |-> $stable(
      regs_perf_addr_i
  ));

  a_read_after_sample :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    regs_perf_read_low_i |-> $past(
      regs_perf_sample_i
  ));

  logic [PERF_W-1:0] addressed;

  always_comb begin
    addressed = '0;
    for (int unsigned part = 0; part < NUM_PART; part++) begin
      for (int unsigned index = 0; index < NUM_PERF; index++) begin
        if ((regs_perf_addr_i[PERF_PART_LSB+:PART_W] == PART_W'(part)) &&
            (regs_perf_addr_i[PERF_INDEX_LSB+:PERF_INDEX_W] == PERF_INDEX_W'(index))) begin
          addressed = count_q[part][index];
        end
      end
      if ((regs_perf_addr_i[PERF_PART_LSB+:PART_W] == PART_W'(part)) &&
          (regs_perf_addr_i[PERF_INDEX_LSB+:PERF_INDEX_W] == PERF_INDEX_W'(PERF_MAX_RD_LAT))) begin
        addressed = PERF_W'(max_rd_lat_q[part]);
      end
    end
  end

  a_select_follows_offset :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (regs_perf_read_low_i && $past(
      perf_mapped(regs_perf_addr_i)
  )) |-> select_q == $past(
      addressed
  ));

endmodule
/* verilator lint_on UNUSEDSIGNAL */
