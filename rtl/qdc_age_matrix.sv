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
  // takes the live entries of the cycle.
  for (genvar i = 0; i < DEPTH; i++) begin : gen_row
    for (genvar j = 0; j < DEPTH; j++) begin : gen_bit
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          older_q[i][j] <= 1'b0;
          older_same_part_q[i][j] <= 1'b0;
        end else if (second_onehot[j]) begin
          older_q[i][j] <= second_column[i];
          older_same_part_q[i][j] <= second_column_same_part[i];
        end else if (first_onehot[j]) begin
          older_q[i][j] <= first_column[i];
          older_same_part_q[i][j] <= first_column_same_part[i];
        end else if (row_write[i]) begin
          older_q[i][j] <= 1'b0;
          older_same_part_q[i][j] <= 1'b0;
        end
      end
    end
  end

  // OLDEST REQUESTER
  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      logic blocked;
      blocked = 1'b0;
      for (int i = 0; i < DEPTH; i++) begin
        blocked |= older_q[i][j] && request_i[i];
      end
      oldest_o[j] = request_i[j] && !blocked;
    end
  end

  assign older_same_part_o = older_same_part_q;

endmodule
