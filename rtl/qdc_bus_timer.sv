// Data-bus timers: earliest RD and WR per rank from the end of the last burst.
module qdc_bus_timer
  import qdc_pkg::*;
  import qdc_tc_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // constraints less one cycle
    input  offset_t                   rd_to_wr_i,
    input  offset_t                   wr_to_rd_i,
    input  offset_t                   rd_to_wr_rank_i,
    input  offset_t                   wr_to_rd_rank_i,
    input  offset_t                   rtrs_i,
    // RD or WR
    input  logic                      column_i,
    input  logic                      column_write_i,
    input  logic       [  RANK_W-1:0] column_rank_i,
    input  slot_mask_t                column_slot_i,
    // codes and flags, per rank
    output logic       [  CODE_W-1:0] rd_code_o      [NUM_RANK],
    output logic       [  CODE_W-1:0] wr_code_o      [NUM_RANK],
    output logic       [NUM_RANK-1:0] rd_ok_next_o,
    output logic       [NUM_RANK-1:0] wr_ok_next_o
);

  // Every burst starts after the end of every earlier one, so one timer per
  // rank and direction covers both the no-overlap rule and the rank switch.
  // A command in the direction of the last burst waits exactly one burst.
  /* verilator lint_off PINCONNECTEMPTY */
  // The raw timer values are read only through their decayed copies.
  for (genvar rank = 0; rank < NUM_RANK; rank++) begin : g_rank
    logic [TIMER_W-1:0] rd_decay;
    logic [CODE_W-1:0] rd_decay_code;
    logic [TIMER_W-1:0] wr_decay;
    logic [CODE_W-1:0] wr_decay_code;
    logic [CODE_W-1:0] rd_next;
    logic [CODE_W-1:0] wr_next;
    logic same_rank;
    offset_t rd_delay;
    offset_t wr_delay;
    timer_load_t rd_load;
    timer_load_t wr_load;

    assign same_rank = column_rank_i == RANK_W'(rank);
    always_comb begin
      if (column_write_i) begin
        rd_delay = same_rank ? wr_to_rd_i : wr_to_rd_rank_i;
        wr_delay = same_rank ? '0 : rtrs_i;
      end else begin
        rd_delay = same_rank ? '0 : rtrs_i;
        wr_delay = same_rank ? rd_to_wr_i : rd_to_wr_rank_i;
      end
    end
    assign rd_load = later_load_at(rd_decay, rd_decay_code, slot_table(rd_delay), column_slot_i);
    assign wr_load = later_load_at(wr_decay, wr_decay_code, slot_table(wr_delay), column_slot_i);

    qdc_slot_timer #(
        .WIDTH(TIMER_W)
    ) u_rd_timer (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .load_i       (column_i),
        .load_value_i (rd_load.value),
        .load_code_i  (rd_load.code),
        .value_o      (),
        .code_o       (rd_code_o[rank]),
        .decay_value_o(rd_decay),
        .decay_code_o (rd_decay_code),
        .next_code_o  (rd_next)
    );

    qdc_slot_timer #(
        .WIDTH(TIMER_W)
    ) u_wr_timer (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .load_i       (column_i),
        .load_value_i (wr_load.value),
        .load_code_i  (wr_load.code),
        .value_o      (),
        .code_o       (wr_code_o[rank]),
        .decay_value_o(wr_decay),
        .decay_code_o (wr_decay_code),
        .next_code_o  (wr_next)
    );

    assign rd_ok_next_o[rank] = !rd_next[SLOT_W];
    assign wr_ok_next_o[rank] = !wr_next[SLOT_W];
  end
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
