// Assertion that the oldest read candidate of the first partition is picked at once.
/* verilator lint_off UNUSEDSIGNAL */
module qdc_sched_pick_order_checker
  import qdc_pkg::*;
(
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic                                          write_mode_i,
    input logic                                          pick_enable_i,
    input qdc_sched_entry_t                              rq_sched_entry_i          [RQ_DEPTH],
    input logic             [RQ_DEPTH-1:0]               rq_sched_older_same_part_i[RQ_DEPTH],
    input logic             [RQ_DEPTH-1:0]               rq_col_cand_i,
    input logic             [NUM_PART-1:0][NUM_PART-1:0] part_ahead_i,
    input qdc_col_pick_t                                 col_pick_i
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

  // OLDEST OF THE FIRST PARTITION
  // In read mode the write queue has no column candidate, so a read that S1a finds the oldest
  // column candidate of the partition first in the order is picked by S1b in that cycle or
  // the next.
  logic [RQ_DEPTH-1:0] leader;
  logic [RQ_DEPTH-1:0] leader_q;
  logic [RQ_DEPTH-1:0] picked;
  logic [RQ_DEPTH-1:0] picked_q;
  logic [NUM_PART-1:0] has_now;

  always_comb begin
    has_now = '0;
    for (int j = 0; j < RQ_DEPTH; j++) begin
      if (rq_col_cand_i[j]) begin
        has_now[rq_sched_entry_i[j].part] = 1'b1;
      end
    end
    for (int j = 0; j < RQ_DEPTH; j++) begin
      leader[j] = rq_col_cand_i[j] && !write_mode_i;
      for (int i = 0; i < RQ_DEPTH; i++) begin
        if (i != j && rq_col_cand_i[i] && rq_sched_older_same_part_i[i][j]) begin
          leader[j] = 1'b0;
        end
      end
      for (int q = 0; q < NUM_PART; q++) begin
        if (has_now[q] && part_ahead_i[q][rq_sched_entry_i[j].part]
            && PART_W'(q) != rq_sched_entry_i[j].part) begin
          leader[j] = 1'b0;
        end
      end
      picked[j] = col_pick_i.valid && !col_pick_i.write && col_pick_i.idx == RQ_IDX_W'(j);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leader_q <= '0;
      picked_q <= '0;
    end else begin
      leader_q <= leader;
      picked_q <= picked;
    end
  end

  a_pick_oldest_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (leader_q & ~picked_q & ~picked & {RQ_DEPTH{pick_enable_i}}) == '0);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
