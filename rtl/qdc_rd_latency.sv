// Read latency from the AR handshake to the last R handshake, stamped per return-buffer entry.
module qdc_rd_latency
  import qdc_pkg::*;
  import qdc_obs_pkg::*;
#(
    parameter int unsigned ENTRIES = RQ_HOST
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       ar_handshake_i,
    input  logic                       fe_rb_alloc_valid_i,
    input  logic        [RQ_IDX_W-1:0] fe_rb_alloc_idx_i,
    input  logic                       r_done_valid_i,
    input  logic        [RQ_IDX_W-1:0] r_done_idx_i,
    input  logic        [  PART_W-1:0] r_done_part_i,
    output qdc_rd_lat_t                rb_perf_rd_lat_o
);

  // A stamp is the low RD_LAT_W bits of a free-running cycle count. Each stamp
  // also counts the wraps of that count since it was taken, up to two, which
  // is enough to tell a latency past the 16-bit range from a short one.
  localparam int unsigned EPOCH_W = 2;
  localparam logic [EPOCH_W-1:0] EPOCH_MAX = 2'd2;
  localparam int unsigned ELAPSED_W = EPOCH_W + RD_LAT_W;

  function automatic logic [EPOCH_W-1:0] epoch_step(logic [EPOCH_W-1:0] epochs, logic wrap);
    return (wrap && epochs != EPOCH_MAX) ? epochs + EPOCH_W'(1) : epochs;
  endfunction

  // TIME BASE
  logic [RD_LAT_W-1:0] now_q;
  logic                wrap;

  assign wrap = now_q == '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + RD_LAT_W'(1);
    end
  end

  // AR STAMP
  // A read is allocated exactly one cycle after it leaves the front end's
  // hold stage, and no AR is accepted while one is held, so the stamp of the
  // latest AR handshake belongs to the read being allocated.
  logic [RD_LAT_W-1:0] ar_stamp_q;
  logic [ EPOCH_W-1:0] ar_epochs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_stamp_q  <= '0;
      ar_epochs_q <= '0;
    end else if (ar_handshake_i) begin
      ar_stamp_q  <= now_q;
      ar_epochs_q <= EPOCH_W'(wrap);
    end else begin
      ar_epochs_q <= epoch_step(ar_epochs_q, wrap);
    end
  end

  // ENTRY STAMPS
  logic [ENTRIES-1:0][RD_LAT_W-1:0] stamp_q;
  logic [ENTRIES-1:0][ EPOCH_W-1:0] epochs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_q  <= '0;
      epochs_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (fe_rb_alloc_valid_i && fe_rb_alloc_idx_i == RQ_IDX_W'(entry)) begin
          stamp_q[entry]  <= ar_stamp_q;
          epochs_q[entry] <= epoch_step(ar_epochs_q, wrap);
        end else begin
          epochs_q[entry] <= epoch_step(epochs_q[entry], wrap);
        end
      end
    end
  end

  // STAGE 1 ENTRY READ
  logic                done_valid_s1_q;
  logic [  PART_W-1:0] done_part_s1_q;
  logic [RD_LAT_W-1:0] done_stamp_s1_q;
  logic [ EPOCH_W-1:0] done_epochs_s1_q;
  logic [RD_LAT_W-1:0] done_now_s1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_s1_q <= 1'b0;
    end else begin
      done_valid_s1_q <= r_done_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_done_valid_i) begin
      done_part_s1_q   <= r_done_part_i;
      done_stamp_s1_q  <= stamp_q[r_done_idx_i];
      done_epochs_s1_q <= epochs_q[r_done_idx_i];
      done_now_s1_q    <= now_q;
    end
  end

  // STAGE 2 ELAPSED CYCLES
  logic [ELAPSED_W-1:0] elapsed;
  logic                 lat_valid_q;
  logic [   PART_W-1:0] lat_part_q;
  logic [ RD_LAT_W-1:0] lat_cycles_q;

  assign elapsed = {done_epochs_s1_q, done_now_s1_q} - ELAPSED_W'(done_stamp_s1_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lat_valid_q <= 1'b0;
    end else begin
      lat_valid_q <= done_valid_s1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_valid_s1_q) begin
      lat_part_q   <= done_part_s1_q;
      lat_cycles_q <= (elapsed[ELAPSED_W-1:RD_LAT_W] != '0) ? '1 : elapsed[RD_LAT_W-1:0];
    end
  end

  assign rb_perf_rd_lat_o = '{valid: lat_valid_q, part: lat_part_q, cycles: lat_cycles_q};

endmodule
