// Assertions for the read latency stamps, against a full-width cycle count of the checker's own.
module qdc_rd_latency_checker
  import qdc_pkg::*;
  import qdc_obs_pkg::*;
#(
    parameter int unsigned ENTRIES = RQ_HOST
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       ar_handshake_i,
    input logic                       fe_rb_alloc_valid_i,
    input logic        [RQ_IDX_W-1:0] fe_rb_alloc_idx_i,
    input logic                       r_done_valid_i,
    input logic        [RQ_IDX_W-1:0] r_done_idx_i,
    input logic        [  PART_W-1:0] r_done_part_i,
    input qdc_rd_lat_t                rb_perf_rd_lat_o
);

  // START OF CHECKS
  // Every variable, the ports of this checker included, starts from a random
  // value, so a clock edge can be seen before the testbench drives the reset.
  // Checks start after the first clock edge in reset.
  logic checks_on;

  initial checks_on = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_on <= 1'b1;
    end
  end

  // The reset both clears the shadow flops and disables the properties.
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned CYCLE_W = 40;
  localparam int unsigned LATENCY_MAX = 2 ** RD_LAT_W - 1;
  localparam int unsigned PIPE_DEPTH = 2;

  // SHADOW STAMPS
  logic [ CYCLE_W-1:0]              cycle_q;
  logic [ CYCLE_W-1:0]              ar_cycle_q;
  logic [         1:0]              outstanding_q;
  logic [ ENTRIES-1:0][CYCLE_W-1:0] entry_cycle_q;
  logic [ CYCLE_W-1:0]              latency;
  logic [RD_LAT_W-1:0]              expected;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q       <= '0;
      ar_cycle_q    <= '0;
      outstanding_q <= '0;
    end else begin
      cycle_q       <= cycle_q + CYCLE_W'(1);
      outstanding_q <= outstanding_q + 2'(ar_handshake_i) - 2'(fe_rb_alloc_valid_i);
      if (ar_handshake_i) begin
        ar_cycle_q <= cycle_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fe_rb_alloc_valid_i) begin
      entry_cycle_q[fe_rb_alloc_idx_i] <= ar_cycle_q;
    end
  end

  assign latency  = cycle_q - entry_cycle_q[r_done_idx_i];
  assign expected = (latency > CYCLE_W'(LATENCY_MAX)) ? '1 : latency[RD_LAT_W-1:0];

  // EXPECTED RESULT PIPE
  logic [PIPE_DEPTH-1:0]               pipe_valid_q;
  logic [PIPE_DEPTH-1:0][  PART_W-1:0] pipe_part_q;
  logic [PIPE_DEPTH-1:0][RD_LAT_W-1:0] pipe_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[0], r_done_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    pipe_part_q   <= {pipe_part_q[0], r_done_part_i};
    pipe_cycles_q <= {pipe_cycles_q[0], expected};
  end

  // ALLOCATION ORDER
  // The stamp of the latest AR belongs to the next allocation only while at
  // most one accepted read waits for its index.
  a_one_read_between_ar_and_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) outstanding_q <= 2'd1);

  a_alloc_has_ar :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fe_rb_alloc_valid_i |-> outstanding_q == 2'd1);

  a_done_host_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    r_done_valid_i |-> r_done_idx_i < RQ_IDX_W'(ENTRIES));

  // LATENCY
  a_latency_valid_follows_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    rb_perf_rd_lat_o.valid == pipe_valid_q[PIPE_DEPTH-1]);

  a_latency_matches_cycle_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    rb_perf_rd_lat_o.valid |-> rb_perf_rd_lat_o.cycles == pipe_cycles_q[PIPE_DEPTH-1] &&
        rb_perf_rd_lat_o.part == pipe_part_q[PIPE_DEPTH-1]);

endmodule
