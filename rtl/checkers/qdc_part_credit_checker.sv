// Assertions for one side's per-partition occupancy counters.
/* verilator lint_off UNUSEDSIGNAL */
module qdc_part_credit_checker
  import qdc_pkg::*;
#(
    parameter int unsigned SIZE = RQ_HOST,
    parameter int unsigned RESERVE_W = 6
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               alloc_valid_i,
    input logic [  PART_W-1:0]                alloc_part_i,
    input logic [         1:0]                release_valid_i,
    input logic [         1:0][   PART_W-1:0] release_part_i,
    input logic                               room_next_i,
    input logic                               port_open_next_i,
    input logic                               port_any_next_i,
    input logic [NUM_PART-1:0]                part_ready_o,
    input logic [NUM_PART-1:0]                part_open_o,
    input logic [NUM_PART-1:0]                port_ready_o,
    input logic [NUM_PART-1:0][ QCOUNT_W-1:0] occupancy_q,
    input logic [NUM_PART-1:0][RESERVE_W-1:0] reserve_i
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

  // The properties are disabled by the reset that the design uses asynchronously.
  /* verilator lint_off SYNCASYNCNET */

  logic [NUM_PART-1:0] underflow;
  logic [NUM_PART-1:0] overflow;
  logic [QCOUNT_W+PART_W:0] total;

  always_comb begin
    total = '0;
    for (int unsigned part = 0; part < NUM_PART; part++) begin
      int unsigned released;
      released = 0;
      for (int unsigned port = 0; port < 2; port++) begin
        if (release_valid_i[port] && release_part_i[port] == PART_W'(part)) begin
          released++;
        end
      end
      underflow[part] = 32'(occupancy_q[part]) < released;
      overflow[part] = occupancy_q[part] > QCOUNT_W'(SIZE);
      total = total + (QCOUNT_W + PART_W + 1)'(occupancy_q[part]);
    end
  end

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) underflow == '0);

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) overflow == '0);

  a_total_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) total <= (QCOUNT_W + PART_W + 1)'(SIZE));

  a_ready_needs_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !room_next_i |=> part_ready_o == '0);

  // A port bit is a copy of the credit bit, unless every partition was opened.
  a_port_within_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !port_any_next_i |=> (port_ready_o & ~part_ready_o) == '0);

  a_port_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !port_open_next_i |=> port_ready_o == '0);

  // An allocation is only made against a set credit bit, so one request a cycle is covered.
  // A request that needs no DRAM may use the bit that leaves cap and ACT limit aside.
  a_alloc_with_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) alloc_valid_i |-> part_open_o[alloc_part_i]);

  a_ready_within_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) (part_ready_o & ~part_open_o) == '0);

  // SHADOW COUNTS
  localparam int unsigned SUM_W = QCOUNT_W + PART_W + 1;

  logic [NUM_PART-1:0][ QCOUNT_W-1:0] held_q;
  logic [NUM_PART-1:0][ QCOUNT_W-1:0] released;
  logic [   SUM_W-1:0]                term_total;
  logic [NUM_PART-1:0][RESERVE_W-1:0] reserve_last_q;
  logic [         1:0]                reserve_change_q;  // commits one and two cycles ago
  logic                               reserve_change;
  logic                               overcommit;
  logic                               overcommitted_q;

  always_comb begin
    term_total = '0;
    for (int unsigned part = 0; part < NUM_PART; part++) begin
      released[part] = '0;
      for (int unsigned port = 0; port < 2; port++) begin
        if (release_valid_i[port] && release_part_i[port] == PART_W'(part)) begin
          released[part] = released[part] + QCOUNT_W'(1);
        end
      end
      term_total = term_total + ((held_q[part] > QCOUNT_W'(reserve_i[part]))
                                 ? SUM_W'(held_q[part]) : SUM_W'(reserve_i[part]));
    end
  end

  // A commit that raises a reserve under occupancy may drive the pool negative. The ready
  // bits of the commit cycle and the next one were formed from the old reserves, so the
  // requests they let in count as occupancy at the commit.
  assign reserve_change = reserve_i != reserve_last_q;
  assign overcommit = (reserve_change || reserve_change_q != '0) && term_total > SUM_W'(SIZE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      reserve_last_q <= '0;
      reserve_change_q <= '0;
      overcommitted_q <= 1'b0;
    end else begin
      for (int unsigned part = 0; part < NUM_PART; part++) begin
        held_q[part] <= held_q[part] - released[part]
            + QCOUNT_W'(alloc_valid_i && alloc_part_i == PART_W'(part));
      end
      reserve_last_q   <= reserve_i;
      reserve_change_q <= {reserve_change_q[0], reserve_change};
      if (overcommit) begin
        overcommitted_q <= 1'b1;
      end
    end
  end

  a_counts_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) occupancy_q == held_q);

  a_pool_not_negative :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    overcommitted_q || overcommit || term_total <= SUM_W'(SIZE));

endmodule
/* verilator lint_on UNUSEDSIGNAL */
