// Assertions for the return buffer: allocation, completion, per-ID order and skid bounds.
/* verilator lint_off UNUSEDSIGNAL */
module qdc_return_buffer_checker
  import qdc_pkg::*;
#(
    parameter int unsigned ENTRIES = RQ_HOST,
    parameter int unsigned SKID_DEPTH = 4,
    parameter int unsigned LEN_W = 8
) (
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    input logic                                                  fe_rb_alloc_valid_i,
    input logic         [            RQ_IDX_W-1:0]               fe_rb_alloc_idx_i,
    input logic         [            AXI_ID_W-1:0]               fe_rb_alloc_id_i,
    input logic         [                     1:0]               fe_rb_alloc_resp_i,
    input logic                                                  dec_host,
    input qdc_dec_out_t                                          dec_out_i,
    input logic                                                  fwd_accept,
    input qdc_fwd_t                                              wq_rb_fwd_i,
    input logic                                                  rb_wq_fwd_ready_o,
    input qdc_rd_cpl_t                                           rq_rb_cpl_i,
    input logic         [             ENTRIES-1:0]               live_q,
    input logic         [             ENTRIES-1:0]               done_q,
    input logic         [             ENTRIES-1:0]               taken_q,
    input logic         [             ENTRIES-1:0][AXI_ID_W-1:0] id_q,
    input logic                                                  take,
    input logic         [            RQ_IDX_W-1:0]               grant_idx,
    input logic         [             ENTRIES-1:0]               grant,
    input logic                                                  read_valid_q,
    input logic         [          SKID_DEPTH-1:0]               skid_valid_q,
    input logic         [          SKID_DEPTH-1:0][RQ_IDX_W-1:0] skid_idx_q,
    input logic                                                  skid_pop,
    input logic         [$clog2(SKID_DEPTH+1)-1:0]               in_flight_q,
    input logic                                                  s_axi_rvalid,
    input logic                                                  s_axi_rready,
    input logic                                                  s_axi_rlast,
    input logic         [            AXI_ID_W-1:0]               s_axi_rid,
    input logic                                                  rb_fe_release_valid_o,
    input logic         [            RQ_IDX_W-1:0]               rb_fe_release_idx_o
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

  localparam int unsigned SEQ_W = 32;

  // ALLOCATION AGE
  // A private allocation count per entry, independent of the design's age matrix.
  logic [  SEQ_W-1:0]            seq_next_q;
  logic [ENTRIES-1:0][SEQ_W-1:0] seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_next_q <= '0;
    end else if (fe_rb_alloc_valid_i) begin
      seq_next_q <= seq_next_q + SEQ_W'(1);
      seq_q[fe_rb_alloc_idx_i] <= seq_next_q;
    end
  end

  // ALLOCATION
  a_alloc_host_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fe_rb_alloc_valid_i |-> fe_rb_alloc_idx_i < RQ_IDX_W'(ENTRIES));

  a_alloc_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fe_rb_alloc_valid_i |-> !live_q[fe_rb_alloc_idx_i]);

  // COMPLETION
  a_dec_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    dec_host |-> live_q[dec_out_i.tag.idx] && !done_q[dec_out_i.tag.idx]);

  a_fwd_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fwd_accept |-> live_q[wq_rb_fwd_i.idx] && !done_q[wq_rb_fwd_i.idx]);

  a_cpl_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    rq_rb_cpl_i.valid |-> live_q[rq_rb_cpl_i.idx] && !done_q[rq_rb_cpl_i.idx]);

  a_sources_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !(dec_host && fwd_accept && dec_out_i.tag.idx == wq_rb_fwd_i.idx)
        && !(dec_host && rq_rb_cpl_i.valid && dec_out_i.tag.idx == rq_rb_cpl_i.idx)
        && !(fwd_accept && rq_rb_cpl_i.valid && wq_rb_fwd_i.idx == rq_rb_cpl_i.idx));

  a_fwd_yields_to_dec :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) dec_host |-> !rb_wq_fwd_ready_o);

  // PER-ID ORDER
  // Neither the arbiter nor R may pass an older live entry of the same ID.
  logic [ENTRIES-1:0] take_passes;
  logic [ENTRIES-1:0] pop_passes;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      take_passes[entry] = live_q[entry] && !taken_q[entry] && !grant[entry]
          && id_q[entry] == id_q[grant_idx] && seq_q[entry] < seq_q[grant_idx];
      pop_passes[entry] = live_q[entry] && RQ_IDX_W'(entry) != skid_idx_q[0]
          && id_q[entry] == id_q[skid_idx_q[0]] && seq_q[entry] < seq_q[skid_idx_q[0]];
    end
  end

  a_take_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) take |-> $onehot(grant));

  a_take_in_id_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) take |-> take_passes == '0);

  a_take_ready_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    take |-> live_q[grant_idx] && done_q[grant_idx] && !taken_q[grant_idx]);

  a_r_in_id_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) skid_pop |-> pop_passes == '0);

  a_release_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    skid_pop |-> live_q[skid_idx_q[0]] && taken_q[skid_idx_q[0]]);

  // SKID FIFO
  a_skid_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    read_valid_q |-> !skid_valid_q[SKID_DEPTH-1] || skid_pop);

  a_in_flight_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) in_flight_q <= ($clog2(
      SKID_DEPTH + 1
  ))'(SKID_DEPTH));

  // RELEASE
  // Shadow entries kept from the ports alone: allocated until released, completed by
  // an error response at allocation or by one completion.
  logic [ ENTRIES-1:0]               held_q;
  logic [ ENTRIES-1:0]               finished_q;
  logic [ ENTRIES-1:0][AXI_ID_W-1:0] held_id_q;
  logic                              last_beat_q;
  logic [AXI_ID_W-1:0]               last_beat_id_q;
  logic                              release_in_id_order;
  logic                              release_matches_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      finished_q <= '0;
      last_beat_q <= 1'b0;
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (rb_fe_release_valid_o && rb_fe_release_idx_o == RQ_IDX_W'(entry)) begin
          held_q[entry] <= 1'b0;
        end
        if ((dec_host && dec_out_i.tag.idx == RQ_IDX_W'(entry))
            || (fwd_accept && wq_rb_fwd_i.idx == RQ_IDX_W'(entry))
            || (rq_rb_cpl_i.valid && rq_rb_cpl_i.idx == RQ_IDX_W'(entry))) begin
          finished_q[entry] <= 1'b1;
        end
        if (fe_rb_alloc_valid_i && fe_rb_alloc_idx_i == RQ_IDX_W'(entry)) begin
          held_q[entry] <= 1'b1;
          finished_q[entry] <= fe_rb_alloc_resp_i != AXI_RESP_OKAY;
          held_id_q[entry] <= fe_rb_alloc_id_i;
        end
      end
      last_beat_q <= s_axi_rvalid && s_axi_rready && s_axi_rlast;
      last_beat_id_q <= s_axi_rid;
    end
  end

  always_comb begin
    release_in_id_order = 1'b1;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (held_q[entry] && RQ_IDX_W'(entry) != rb_fe_release_idx_o
          && held_id_q[entry] == held_id_q[rb_fe_release_idx_o]
          && seq_q[entry] < seq_q[rb_fe_release_idx_o]) begin
        release_in_id_order = 1'b0;
      end
    end
    release_matches_beat = rb_fe_release_valid_o == last_beat_q
        && (!last_beat_q || last_beat_id_q == held_id_q[rb_fe_release_idx_o]);
  end

  a_release_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !rb_fe_release_valid_o
        || (held_q[rb_fe_release_idx_o] && finished_q[rb_fe_release_idx_o]));

  a_release_in_id_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !rb_fe_release_valid_o || release_in_id_order);

  a_release_matches_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) release_matches_beat);

  // RELEASE WITHIN A BOUND
  // The oldest held entry, once finished, is released within RELEASE_WAIT cycles with RREADY
  // high. Ahead of it are at most SKID_DEPTH younger reads already taken, each of up to
  // 2^LEN_W beats, then its own beats and the take, read and release stages.
  localparam int unsigned RELEASE_WAIT = (SKID_DEPTH + 1) * (1 << LEN_W) + 4;
  localparam int unsigned WAIT_W = $clog2(RELEASE_WAIT + 2);

  logic                oldest_valid;
  logic [RQ_IDX_W-1:0] oldest_idx;
  logic [  WAIT_W-1:0] oldest_wait_q;

  always_comb begin
    oldest_valid = 1'b0;
    oldest_idx   = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (held_q[entry] && (!oldest_valid || seq_q[entry] < seq_q[oldest_idx])) begin
        oldest_valid = 1'b1;
        oldest_idx   = RQ_IDX_W'(entry);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_wait_q <= '0;
    end else if ((rb_fe_release_valid_o && rb_fe_release_idx_o == oldest_idx) || !oldest_valid
                 || !finished_q[oldest_idx]) begin
      oldest_wait_q <= '0;
    end else if (s_axi_rready && oldest_wait_q != '1) begin
      oldest_wait_q <= oldest_wait_q + WAIT_W'(1);
    end
  end

  a_release_within_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    oldest_wait_q <= WAIT_W'(RELEASE_WAIT));

endmodule
/* verilator lint_on UNUSEDSIGNAL */
