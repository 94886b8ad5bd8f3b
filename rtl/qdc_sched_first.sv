// First partition in the partition order that has a candidate.
module qdc_sched_first
  import qdc_pkg::*;
(
    input  logic [NUM_PART-1:0]               has_i,
    input  logic [NUM_PART-1:0][NUM_PART-1:0] ahead_i,  // [q][p]: q is served before p
    output logic [NUM_PART-1:0]               first_o
);

  always_comb begin
    for (int p = 0; p < NUM_PART; p++) begin
      logic beaten;
      beaten = 1'b0;
      for (int q = 0; q < NUM_PART; q++) begin
        beaten |= has_i[q] && ahead_i[q][p];
      end
      first_o[p] = has_i[p] && !beaten;
    end
  end

endmodule
