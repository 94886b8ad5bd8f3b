// Scheduler S1b for one queue: step past the last pick and mux out the winners.
module qdc_sched_pick
  import qdc_pkg::*;
#(
    parameter int unsigned DEPTH = RQ_DEPTH,
    parameter bit WRITE_QUEUE = 1'b0,
    localparam int unsigned IDX_W = $clog2(DEPTH)
) (
    input  qdc_sched_entry_t                              entry_i             [   DEPTH],
    input  logic             [   DEPTH-1:0]               col_oldest_s1a_i,
    input  logic             [   DEPTH-1:0]               col_second_s1a_i,
    input  logic             [NUM_PART-1:0]               col_has_s1a_i,
    input  logic             [NUM_PART-1:0]               col_has_two_s1a_i,
    input  logic             [   DEPTH-1:0]               act_oldest_s1a_i,
    input  logic             [   DEPTH-1:0]               pre_oldest_s1a_i,
    // Only the fields that name the last picks are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  qdc_col_pick_t                                 sched_col_pick_i,
    input  qdc_row_pick_t                                 sched_row_pick_i    [       2],
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                          col_substitute_o,
    output logic             [NUM_PART-1:0]               col_has_o,
    output logic             [NUM_PART-1:0]               col_has_substitute_o,
    output logic             [NUM_RANK-1:0][NUM_PART-1:0] act_has_o,
    output logic             [NUM_PART-1:0]               pre_has_o,
    input  logic             [NUM_PART-1:0]               col_select_i,
    input  logic             [NUM_RANK-1:0][NUM_PART-1:0] act_select_i,
    input  logic             [NUM_PART-1:0]               pre_select_i,
    output qdc_col_pick_t                                 col_pick_o,
    output qdc_row_pick_t                                 act_pick_o          [NUM_RANK],
    output qdc_row_pick_t                                 pre_pick_o
);

  localparam int unsigned RANK_LSB = BANK_W - RANK_W;
  localparam int unsigned TAG_W = $bits(qdc_rd_tag_t);

  // LAST COLUMN PICK
  // S1a ran in the same cycle as the last pick, so that pick may still be its partition's oldest
  // here, and the second oldest of that partition stands in for it.
  logic             prev_here;
  logic [DEPTH-1:0] prev_onehot;
  logic             prev_was_oldest;
  logic [DEPTH-1:0] col_eff;

  assign prev_here = sched_col_pick_i.valid && (sched_col_pick_i.write == WRITE_QUEUE);

  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      prev_onehot[j] = prev_here && (sched_col_pick_i.idx[IDX_W-1:0] == IDX_W'(j));
    end
    prev_was_oldest = |(col_oldest_s1a_i & prev_onehot);

    for (int j = 0; j < DEPTH; j++) begin
      col_eff[j] = (col_oldest_s1a_i[j] && !prev_onehot[j])
          || (col_second_s1a_i[j] && prev_was_oldest
              && (entry_i[j].part == sched_col_pick_i.part));
    end

    for (int p = 0; p < NUM_PART; p++) begin
      if (prev_here && (sched_col_pick_i.part == PART_W'(p))) begin
        col_has_substitute_o[p] = col_has_two_s1a_i[p];
      end else begin
        col_has_substitute_o[p] = col_has_s1a_i[p];
      end
    end
  end

  // The partition choice is made both ways and selected late, to keep this mux off its path.
  assign col_substitute_o = prev_was_oldest;
  assign col_has_o = col_has_s1a_i;

  // LAST ROW PICKS
  // A partition whose oldest row candidate sits on a bank just picked sits this cycle out.
  logic [DEPTH-1:0] act_eff;
  logic [DEPTH-1:0] pre_eff;

  always_comb begin
    act_has_o = '0;
    pre_has_o = '0;
    for (int j = 0; j < DEPTH; j++) begin
      logic row_bank_picked;
      row_bank_picked = (sched_row_pick_i[0].valid && sched_row_pick_i[0].bank == entry_i[j].bank)
          || (sched_row_pick_i[1].valid && sched_row_pick_i[1].bank == entry_i[j].bank);
      act_eff[j] = act_oldest_s1a_i[j] && !row_bank_picked;
      pre_eff[j] = pre_oldest_s1a_i[j] && !row_bank_picked;
      if (act_eff[j]) begin
        act_has_o[entry_i[j].bank[RANK_LSB+:RANK_W]][entry_i[j].part] = 1'b1;
      end
      if (pre_eff[j]) begin
        pre_has_o[entry_i[j].part] = 1'b1;
      end
    end
  end

  // SCRUB WRITE-BACK
  // Row commands of write entry 63 and of its fill are charged to no partition.
  logic [DEPTH-1:0] scrub_owned;

  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      if (WRITE_QUEUE) begin
        scrub_owned[j] = j == WQ_SCRUB_IDX;
      end else begin
        scrub_owned[j] = (entry_i[j].tag.kind == RTAG_FILL)
            && (entry_i[j].tag.idx == RQ_IDX_W'(WQ_SCRUB_IDX));
      end
    end
  end

  // WINNER MUX
  logic [DEPTH-1:0] col_win;
  logic [DEPTH-1:0] act_win;
  logic [DEPTH-1:0] pre_win;

  logic [TAG_W-1:0] col_tag;

  always_comb begin
    col_pick_o = '0;
    col_tag = '0;
    pre_pick_o = '0;
    for (int r = 0; r < NUM_RANK; r++) begin
      act_pick_o[r] = '0;
    end

    for (int j = 0; j < DEPTH; j++) begin
      logic [RANK_W-1:0] rank;
      rank = entry_i[j].bank[RANK_LSB+:RANK_W];
      col_win[j] = col_eff[j] && col_select_i[entry_i[j].part];
      act_win[j] = act_eff[j] && act_select_i[rank][entry_i[j].part];
      pre_win[j] = pre_eff[j] && pre_select_i[entry_i[j].part];

      if (col_win[j]) begin
        col_pick_o.valid |= 1'b1;
        col_pick_o.idx |= RQ_IDX_W'(j);
        col_pick_o.bank |= entry_i[j].bank;
        col_pick_o.row |= entry_i[j].row;
        col_pick_o.col |= entry_i[j].col;
        col_pick_o.part |= entry_i[j].part;
        col_tag |= entry_i[j].tag;
      end

      for (int r = 0; r < NUM_RANK; r++) begin
        if (act_win[j] && (rank == RANK_W'(r))) begin
          act_pick_o[r].valid |= 1'b1;
          act_pick_o[r].idx |= RQ_IDX_W'(j);
          act_pick_o[r].bank |= entry_i[j].bank;
          act_pick_o[r].row |= entry_i[j].row;
          act_pick_o[r].part |= entry_i[j].part;
          act_pick_o[r].charged |= !scrub_owned[j];
        end
      end

      if (pre_win[j]) begin
        pre_pick_o.valid |= 1'b1;
        pre_pick_o.idx |= RQ_IDX_W'(j);
        pre_pick_o.bank |= entry_i[j].bank;
        pre_pick_o.row |= entry_i[j].row;
        pre_pick_o.part |= entry_i[j].part;
        pre_pick_o.charged |= !scrub_owned[j];
      end
    end

    col_pick_o.tag   = qdc_rd_tag_t'(col_tag);
    col_pick_o.write = WRITE_QUEUE;
    pre_pick_o.pre   = 1'b1;
    pre_pick_o.write = WRITE_QUEUE;
    for (int r = 0; r < NUM_RANK; r++) begin
      act_pick_o[r].write = WRITE_QUEUE;
    end
  end

endmodule
