// Read return buffer with per-ID ordering, oldest-first R arbitration and a skid FIFO to R.
module qdc_return_buffer
  import qdc_pkg::*;
  import qdc_obs_pkg::*;
#(
    parameter int unsigned ENTRIES = RQ_HOST,
    parameter int unsigned ID_W = AXI_ID_W,
    parameter int unsigned LEN_W = 8
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          phy_fatal_i,
    input  logic                          fe_rb_ar_handshake_i,
    input  logic                          fe_rb_alloc_valid_i,
    input  logic         [  RQ_IDX_W-1:0] fe_rb_alloc_idx_i,
    input  logic         [      ID_W-1:0] fe_rb_alloc_id_i,
    input  logic         [    PART_W-1:0] fe_rb_alloc_part_i,
    input  logic         [           1:0] fe_rb_alloc_resp_i,
    input  logic         [     LEN_W-1:0] fe_rb_alloc_len_i,
    // The decoder's CE, device and syndrome fields are for the error log, not for R.
    /* verilator lint_off UNUSEDSIGNAL */
    input  qdc_dec_out_t                  dec_out_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  qdc_fwd_t                      wq_rb_fwd_i,
    output logic                          rb_wq_fwd_ready_o,
    input  qdc_rd_cpl_t                   rq_rb_cpl_i,
    output logic         [      ID_W-1:0] s_axi_rid,
    output logic         [AXI_DATA_W-1:0] s_axi_rdata,
    output logic         [           1:0] s_axi_rresp,
    output logic                          s_axi_rlast,
    output logic                          s_axi_rvalid,
    input  logic                          s_axi_rready,
    output logic                          rb_fe_release_valid_o,
    output logic         [  RQ_IDX_W-1:0] rb_fe_release_idx_o,
    output logic         [    PART_W-1:0] rb_fe_release_part_o,
    output qdc_rd_lat_t                   rb_perf_rd_lat_o
);

  localparam int unsigned AGE_BITS = ENTRIES * (ENTRIES - 1) / 2;
  localparam int unsigned SKID_DEPTH = 4;  // covers the arbiter-to-R latency at one beat per cycle
  localparam int unsigned SKID_COUNT_W = $clog2(SKID_DEPTH + 1);

  // Bit of the triangular age store that says entry low is older than entry high.
  function automatic int unsigned age_bit(int unsigned low, int unsigned high);
    return low * ENTRIES - (low * (low + 1)) / 2 + (high - low - 1);
  endfunction

  // ENTRY STATE
  logic [ ENTRIES-1:0]               live_q;
  logic [ ENTRIES-1:0]               done_q;
  logic [ ENTRIES-1:0]               taken_q;  // picked by the R arbiter
  logic [ ENTRIES-1:0]               tail_q;  // youngest untaken entry of its ID
  logic [ ENTRIES-1:0]               wait_q;  // predecessor not yet taken
  logic [ ENTRIES-1:0]               no_data_q;
  logic [ ENTRIES-1:0][RQ_IDX_W-1:0] pred_q;
  logic [ ENTRIES-1:0][    ID_W-1:0] id_q;
  logic [ ENTRIES-1:0][         1:0] resp_q;
  logic [ ENTRIES-1:0][   LEN_W-1:0] len_q;
  logic [ ENTRIES-1:0][  PART_W-1:0] part_q;
  logic [AGE_BITS-1:0]               older_q;

  // PREDECESSOR SEARCH
  logic [ ENTRIES-1:0]               pred_match;
  logic                              pred_found;
  logic [RQ_IDX_W-1:0]               pred_idx;
  logic [ ENTRIES-1:0]               alloc_onehot;

  always_comb begin
    pred_idx = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      pred_match[entry] = live_q[entry] && tail_q[entry] && !taken_q[entry]
          && id_q[entry] == fe_rb_alloc_id_i;
      alloc_onehot[entry] = fe_rb_alloc_valid_i && fe_rb_alloc_idx_i == RQ_IDX_W'(entry);
      if (pred_match[entry]) begin
        pred_idx = pred_idx | RQ_IDX_W'(entry);
      end
    end
    pred_found = |pred_match;
  end

  // COMPLETIONS
  logic               dec_host;
  logic               fwd_accept;
  logic [ENTRIES-1:0] dec_onehot;
  logic [ENTRIES-1:0] fwd_onehot;
  logic [ENTRIES-1:0] cpl_onehot;

  assign dec_host = dec_out_i.valid && dec_out_i.tag.kind == RTAG_HOST;
  assign rb_wq_fwd_ready_o = !dec_host;
  assign fwd_accept = wq_rb_fwd_i.valid && !dec_host;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      dec_onehot[entry] = dec_host && dec_out_i.tag.idx == RQ_IDX_W'(entry);
      fwd_onehot[entry] = fwd_accept && wq_rb_fwd_i.idx == RQ_IDX_W'(entry);
      cpl_onehot[entry] = rq_rb_cpl_i.valid && rq_rb_cpl_i.idx == RQ_IDX_W'(entry);
    end
  end

  // R ARBITER
  // A successor whose predecessor was taken last cycle is released through the
  // registered take, so one ID can be taken every cycle.
  logic                                 take_valid_q;
  logic [     ENTRIES-1:0]              take_onehot_q;
  logic [    RQ_IDX_W-1:0]              take_idx_q;
  logic [SKID_COUNT_W-1:0]              in_flight_q;
  logic                                 skid_pop;
  logic [     ENTRIES-1:0]              pred_taken;
  logic [     ENTRIES-1:0]              releasable;
  logic [     ENTRIES-1:0]              grant;
  logic [     ENTRIES-1:0][ENTRIES-1:0] older_than;  // [entry][other]: other is older
  logic                                 take;
  logic [    RQ_IDX_W-1:0]              grant_idx;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      pred_taken[entry] = take_valid_q && take_idx_q == pred_q[entry];
      releasable[entry] = live_q[entry] && done_q[entry] && !taken_q[entry]
          && (!wait_q[entry] || pred_taken[entry]);
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      for (int unsigned other = 0; other < ENTRIES; other++) begin
        if (other < entry) begin
          older_than[entry][other] = older_q[age_bit(other, entry)];
        end else if (other > entry) begin
          older_than[entry][other] = !older_q[age_bit(entry, other)];
        end else begin
          older_than[entry][other] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    grant_idx = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      grant[entry] = releasable[entry] && !(|(releasable & older_than[entry]));
      if (grant[entry]) begin
        grant_idx = grant_idx | RQ_IDX_W'(entry);
      end
    end
  end

  assign take = |releasable && in_flight_q < SKID_COUNT_W'(SKID_DEPTH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_valid_q <= 1'b0;
      take_onehot_q <= '0;
      take_idx_q <= '0;
      in_flight_q <= '0;
    end else begin
      take_valid_q  <= take;
      take_onehot_q <= take ? grant : '0;
      if (take) begin
        take_idx_q <= grant_idx;
      end
      in_flight_q <= in_flight_q + SKID_COUNT_W'(take) - SKID_COUNT_W'(skid_pop);
    end
  end

  // ENTRY UPDATE
  logic [RQ_IDX_W-1:0] skid_head_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      done_q <= '0;
      taken_q <= '0;
      tail_q <= '0;
      wait_q <= '0;
      no_data_q <= '0;
      resp_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (alloc_onehot[entry]) begin
          live_q[entry] <= 1'b1;
          done_q[entry] <= fe_rb_alloc_resp_i != AXI_RESP_OKAY;
          taken_q[entry] <= 1'b0;
          tail_q[entry] <= 1'b1;
          wait_q[entry] <= pred_found;
          no_data_q[entry] <= fe_rb_alloc_resp_i != AXI_RESP_OKAY;
          resp_q[entry] <= fe_rb_alloc_resp_i;
        end else begin
          if (fe_rb_alloc_valid_i && pred_match[entry]) begin
            tail_q[entry] <= 1'b0;
          end
          if (pred_taken[entry]) begin
            wait_q[entry] <= 1'b0;
          end
          if (take && grant[entry]) begin
            taken_q[entry] <= 1'b1;
          end
          if (skid_pop && skid_head_idx == RQ_IDX_W'(entry)) begin
            live_q[entry] <= 1'b0;
          end

          // Completion status
          if (dec_onehot[entry]) begin
            done_q[entry] <= 1'b1;
            resp_q[entry] <= dec_out_i.ue ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          end else if (fwd_onehot[entry]) begin
            done_q[entry] <= 1'b1;
            resp_q[entry] <= wq_rb_fwd_i.err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          end else if (cpl_onehot[entry]) begin
            done_q[entry] <= 1'b1;
            resp_q[entry] <= AXI_RESP_SLVERR;
            no_data_q[entry] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (alloc_onehot[entry]) begin
        pred_q[entry] <= pred_idx;
        id_q[entry]   <= fe_rb_alloc_id_i;
        len_q[entry]  <= fe_rb_alloc_len_i;
        part_q[entry] <= fe_rb_alloc_part_i;
      end
    end
  end

  // AGE MATRIX
  // Only pairs low < high are stored. A new entry is younger than every other one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else if (fe_rb_alloc_valid_i) begin
      for (int unsigned low = 0; low < ENTRIES; low++) begin
        for (int unsigned high = low + 1; high < ENTRIES; high++) begin
          if (alloc_onehot[high]) begin
            older_q[age_bit(low, high)] <= 1'b1;
          end else if (alloc_onehot[low]) begin
            older_q[age_bit(low, high)] <= 1'b0;
          end
        end
      end
    end
  end

  // DATA RAM
  logic [AXI_DATA_W-1:0] ram_rd_data;

  qdc_ram_1r1w #(
      .DEPTH(RQ_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_data_ram (
      .clk_i    (clk_i),
      .wr_en_i  (dec_host || fwd_accept),
      .wr_addr_i(dec_host ? dec_out_i.tag.idx : wq_rb_fwd_i.idx),
      .wr_data_i(dec_host ? dec_out_i.data : wq_rb_fwd_i.data),
      .wr_mask_i('1),
      .rd_en_i  (take_valid_q),
      .rd_addr_i(take_idx_q),
      .rd_data_o(ram_rd_data)
  );

  // READ STAGE
  logic                read_valid_q;
  logic [RQ_IDX_W-1:0] read_idx_q;
  logic [    ID_W-1:0] read_id_q;
  logic [         1:0] read_resp_q;
  logic [   LEN_W-1:0] read_len_q;
  logic [  PART_W-1:0] read_part_q;
  logic                read_no_data_q;
  logic [    ID_W-1:0] take_id;
  logic [         1:0] take_resp;
  logic [   LEN_W-1:0] take_len;
  logic [  PART_W-1:0] take_part;
  logic                take_no_data;

  always_comb begin
    take_id = '0;
    take_resp = '0;
    take_len = '0;
    take_part = '0;
    take_no_data = 1'b0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (take_onehot_q[entry]) begin
        take_id |= id_q[entry];
        take_resp |= resp_q[entry];
        take_len |= len_q[entry];
        take_part |= part_q[entry];
        take_no_data |= no_data_q[entry];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= take_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_valid_q) begin
      read_idx_q <= take_idx_q;
      read_id_q <= take_id;
      read_resp_q <= take_resp;
      read_len_q <= take_len;
      read_part_q <= take_part;
      read_no_data_q <= take_no_data;
    end
  end

  // SKID FIFO
  // Entry 0 drives R. Error reads stay at the head for their whole beat count.
  logic [SKID_DEPTH-1:0]                 skid_valid_q;
  logic [SKID_DEPTH-1:0][  RQ_IDX_W-1:0] skid_idx_q;
  logic [SKID_DEPTH-1:0][      ID_W-1:0] skid_id_q;
  logic [SKID_DEPTH-1:0][           1:0] skid_resp_q;
  logic [SKID_DEPTH-1:0][     LEN_W-1:0] skid_len_q;
  logic [SKID_DEPTH-1:0][    PART_W-1:0] skid_part_q;
  logic [SKID_DEPTH-1:0]                 skid_last_q;
  logic [SKID_DEPTH-1:0][AXI_DATA_W-1:0] skid_data_q;
  logic [     LEN_W-1:0]                 head_beat_q;
  logic                                  skid_beat;
  logic [SKID_DEPTH-1:0]                 kept_valid;
  logic [SKID_DEPTH-1:0]                 skid_load;
  logic [SKID_DEPTH-1:0]                 skid_from_next;
  logic [SKID_DEPTH-1:0]                 skid_valid_d;
  logic [AXI_DATA_W-1:0]                 push_data;

  assign skid_beat = skid_valid_q[0] && s_axi_rready;
  assign skid_pop = skid_beat && skid_last_q[0];
  assign skid_head_idx = skid_idx_q[0];
  assign push_data = read_no_data_q ? '0 : ram_rd_data;

  always_comb begin
    for (int unsigned slot = 0; slot < SKID_DEPTH; slot++) begin
      if (skid_pop) begin
        kept_valid[slot] = (slot + 1 < SKID_DEPTH) ? skid_valid_q[(slot+1)%SKID_DEPTH] : 1'b0;
      end else begin
        kept_valid[slot] = skid_valid_q[slot];
      end
    end
    for (int unsigned slot = 0; slot < SKID_DEPTH; slot++) begin
      logic push_here;
      push_here = read_valid_q && !kept_valid[slot]
          && (slot == 0 || kept_valid[(slot+SKID_DEPTH-1)%SKID_DEPTH]);
      skid_from_next[slot] = skid_pop && kept_valid[slot];
      skid_load[slot] = skid_from_next[slot] || push_here;
      skid_valid_d[slot] = kept_valid[slot] || push_here;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= '0;
      head_beat_q  <= '0;
    end else begin
      skid_valid_q <= skid_valid_d;
      if (skid_pop) begin
        head_beat_q <= '0;
      end else if (skid_beat) begin
        head_beat_q <= head_beat_q + LEN_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < SKID_DEPTH; slot++) begin
      if (skid_load[slot]) begin
        if (skid_from_next[slot]) begin
          skid_idx_q[slot]  <= skid_idx_q[(slot+1)%SKID_DEPTH];
          skid_id_q[slot]   <= skid_id_q[(slot+1)%SKID_DEPTH];
          skid_resp_q[slot] <= skid_resp_q[(slot+1)%SKID_DEPTH];
          skid_len_q[slot]  <= skid_len_q[(slot+1)%SKID_DEPTH];
          skid_part_q[slot] <= skid_part_q[(slot+1)%SKID_DEPTH];
          skid_last_q[slot] <= skid_last_q[(slot+1)%SKID_DEPTH];
          skid_data_q[slot] <= skid_data_q[(slot+1)%SKID_DEPTH];
        end else begin
          skid_idx_q[slot]  <= read_idx_q;
          skid_id_q[slot]   <= read_id_q;
          skid_resp_q[slot] <= read_resp_q;
          skid_len_q[slot]  <= read_len_q;
          skid_part_q[slot] <= read_part_q;
          skid_last_q[slot] <= read_len_q == '0;
          skid_data_q[slot] <= push_data;
        end
      end else if (slot == 0 && skid_beat) begin
        skid_last_q[slot] <= head_beat_q + LEN_W'(1) == skid_len_q[slot];
      end
    end
  end

  // R PORT
  // Under a fatal PHY error every beat presented from then on is SLVERR, buffered ones
  // included. A beat already waiting on RREADY keeps the response it was shown with,
  // because AXI forbids a change while RVALID is high.
  logic       r_stalled_q;
  logic [1:0] r_shown_resp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_stalled_q <= 1'b0;
      r_shown_resp_q <= AXI_RESP_OKAY;
    end else begin
      r_stalled_q <= s_axi_rvalid && !s_axi_rready;
      r_shown_resp_q <= s_axi_rresp;
    end
  end

  assign s_axi_rvalid = skid_valid_q[0];
  assign s_axi_rid = skid_id_q[0];
  assign s_axi_rdata = skid_data_q[0];
  assign s_axi_rlast = skid_last_q[0];
  assign s_axi_rresp = r_stalled_q ? r_shown_resp_q
                     : (phy_fatal_i ? AXI_RESP_SLVERR : skid_resp_q[0]);

  // INDEX RELEASE
  logic                release_valid_q;
  logic [RQ_IDX_W-1:0] release_idx_q;
  logic [  PART_W-1:0] release_part_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
    end else begin
      release_valid_q <= skid_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (skid_pop) begin
      release_idx_q  <= skid_idx_q[0];
      release_part_q <= skid_part_q[0];
    end
  end

  assign rb_fe_release_valid_o = release_valid_q;
  assign rb_fe_release_idx_o   = release_idx_q;
  assign rb_fe_release_part_o  = release_part_q;

  // READ LATENCY
  qdc_rd_latency #(
      .ENTRIES(ENTRIES)
  ) u_rd_latency (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ar_handshake_i     (fe_rb_ar_handshake_i),
      .fe_rb_alloc_valid_i(fe_rb_alloc_valid_i),
      .fe_rb_alloc_idx_i  (fe_rb_alloc_idx_i),
      .r_done_valid_i     (skid_pop),
      .r_done_idx_i       (skid_head_idx),
      .r_done_part_i      (skid_part_q[0]),
      .rb_perf_rd_lat_o   (rb_perf_rd_lat_o)
  );

endmodule
