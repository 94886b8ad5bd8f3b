// Allocation-order matrices of a queue, full age and older-in-the-same-partition.
module qdc_age_matrix
  import qdc_pkg::*;
#(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned IDX_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [ DEPTH-1:0] valid_i,                   // live before this cycle's allocations
    input  logic [PART_W-1:0] part_i           [DEPTH],
    input  logic              first_alloc_i,
    input  logic [ IDX_W-1:0] first_idx_i,
    input  logic [PART_W-1:0] first_part_i,
    input  logic              second_alloc_i,            // younger than the first
    input  logic [ IDX_W-1:0] second_idx_i,
    input  logic [PART_W-1:0] second_part_i,
    input  logic [ DEPTH-1:0] request_i,
    output logic [ DEPTH-1:0] oldest_o,                  // one-hot oldest requester
    output logic [ DEPTH-1:0] older_same_part_o[DEPTH]
);

  logic [DEPTH-1:0] older_q[DEPTH];  // [i][j]: i allocated before j
  logic [DEPTH-1:0] older_same_part_q[DEPTH];
  logic [DEPTH-1:0] first_onehot;
  logic [DEPTH-1:0] second_onehot;
  logic [DEPTH-1:0] first_column;
  logic [DEPTH-1:0] second_column;
  logic [DEPTH-1:0] first_column_same_part;
  logic [DEPTH-1:0] second_column_same_part;
  logic [DEPTH-1:0] row_write;

  // ALLOCATION COLUMNS
  always_comb begin
    first_onehot  = '0;
    second_onehot = '0;
    if (first_alloc_i) begin
      first_onehot[first_idx_i] = 1'b1;
    end
    if (second_alloc_i) begin
      second_onehot[second_idx_i] = 1'b1;
    end
    row_write = first_onehot | second_onehot;

    for (int i = 0; i < DEPTH; i++) begin
      first_column[i] = valid_i[i];
      first_column_same_part[i] = valid_i[i] && (part_i[i] == first_part_i);
      second_column[i] = valid_i[i] || first_onehot[i];
      second_column_same_part[i] = (valid_i[i] && (part_i[i] == second_part_i))
          || (first_onehot[i] && (first_part_i == second_part_i));
    end
    first_column[first_idx_i] = 1'b0;
    first_column_same_part[first_idx_i] = 1'b0;
    second_column[second_idx_i] = 1'b0;
    second_column_same_part[second_idx_i] = 1'b0;
  end

  // MATRIX FLOPS
  // A new entry's row is cleared because it is younger than every live entry, and its column
  // takes the live entries of the cycle. Rows are updated as whole vectors, the second
  // allocation's column over the first's over the row clear.
  logic [DEPTH-1:0] older_next          [DEPTH];
  logic [DEPTH-1:0] older_same_part_next[DEPTH];
  logic             matrix_write;

  assign matrix_write = first_alloc_i || second_alloc_i;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      older_next[i] = row_write[i] ? '0 : older_q[i];
      older_next[i] = (older_next[i] & ~first_onehot) | (first_onehot & {DEPTH{first_column[i]}});
      older_next[i] = (older_next[i] & ~second_onehot) | (second_onehot & {DEPTH{second_column[i]}});

      older_same_part_next[i] = row_write[i] ? '0 : older_same_part_q[i];
      older_same_part_next[i] = (older_same_part_next[i] & ~first_onehot)
          | (first_onehot & {DEPTH{first_column_same_part[i]}});
      older_same_part_next[i] = (older_same_part_next[i] & ~second_onehot)
          | (second_onehot & {DEPTH{second_column_same_part[i]}});
    end
  end

  for (genvar i = 0; i < DEPTH; i++) begin : gen_row
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        older_q[i] <= '0;
        older_same_part_q[i] <= '0;
      end else if (matrix_write) begin
        older_q[i] <= older_next[i];
        older_same_part_q[i] <= older_same_part_next[i];
      end
    end
  end

  // OLDEST REQUESTER
  // Each requester's row blocks the entries it is older than.
  logic [DEPTH-1:0] blocked;

  always_comb begin
    blocked = '0;
    for (int i = 0; i < DEPTH; i++) begin
      blocked |= request_i[i] ? older_q[i] : '0;
    end
  end

  assign oldest_o = request_i & ~blocked;

  assign older_same_part_o = older_same_part_q;

endmodule
