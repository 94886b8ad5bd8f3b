// Write queue with same-line merge, RMW fill, read lookup and forwarding.
module qdc_write_queue
  import qdc_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic             [NUM_PART-1:0] part_capped_i,
    input  logic             [NUM_PART-1:0] part_act_limited_i,
    input  qdc_wr_install_t                 fe_wq_install_i,
    output logic                            wq_fe_install_ready_o,
    input  logic                            scrub_wq_valid_i,
    input  qdc_dram_addr_t                  scrub_wq_addr_i,
    output logic                            wq_scrub_accept_o,
    input  qdc_rd_install_t                 fe_rq_install_i,
    output qdc_wq_lookup_t                  wq_rq_lookup_o,
    input  logic             [RQ_DEPTH-1:0] rq_wq_pending_i,
    input  qdc_dram_addr_t                  rq_wq_addr_i              [RQ_DEPTH],
    output qdc_fill_req_t                   wq_rq_fill_req_o,
    input  logic                            rq_wq_fill_ready_i,
    input  qdc_fill_abort_t                 rq_wq_fill_abort_i,
    input  qdc_fill_abort_t                 rq_wq_fill_withdraw_i,
    output logic             [WQ_DEPTH-1:0] wq_rq_fill_full_o,
    output logic             [WQ_DEPTH-1:0] wq_rq_fill_foreign_o,
    // A fill takes only its tag, data and ue from the decoder, and a pick locks by its index
    /* verilator lint_off UNUSEDSIGNAL */
    input  qdc_dec_out_t                    dec_out_i,
    input  qdc_col_pick_t                   sched_col_pick_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  qdc_issue_t                      tc_issue_i                [NUM_LANE],
    input  qdc_bank_state_t                 tc_bank_state_i           [NUM_BANK],
    input  qdc_wdb_rd_t                     phy_wq_wdb_rd_i,
    output qdc_wr_data_t                    wq_enc_data_o,
    output qdc_fwd_t                        wq_rb_fwd_o,
    input  logic                            rb_wq_fwd_ready_i,
    input  logic                            phy_fatal_i,
    output qdc_sched_entry_t                wq_sched_entry_o          [WQ_DEPTH],
    output logic             [WQ_DEPTH-1:0] wq_sched_older_same_part_o[WQ_DEPTH],
    output logic             [QCOUNT_W-1:0] wq_sched_progress_count_o,
    output logic                            wq_sched_force_write_o,
    output qdc_wq_release_t                 wq_fe_release_o,
    output logic                            wq_regs_poisoned_fill_o
);

  localparam int unsigned GROUPS = 4;  // progress count adds group counts a cycle later
  localparam int unsigned GROUP_W = WQ_DEPTH / GROUPS;
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUP_W + 1);
  localparam logic [WQ_DEPTH-1:0] HOST_MASK = {{(WQ_DEPTH - WQ_HOST) {1'b0}}, {WQ_HOST{1'b1}}};
  localparam logic [WQ_DEPTH-1:0] SCRUB_ONEHOT = WQ_DEPTH'(1) << WQ_SCRUB_IDX;

  typedef struct packed {
    logic                valid;
    logic [WQ_IDX_W-1:0] idx;
    logic                ue;
  } fill_merge_t;

  function automatic logic [WQ_IDX_W-1:0] encode(logic [WQ_DEPTH-1:0] onehot);
    logic [WQ_IDX_W-1:0] idx;
    idx = '0;
    for (int e = 0; e < WQ_DEPTH; e++) begin
      if (onehot[e]) begin
        idx |= WQ_IDX_W'(e);
      end
    end
    return idx;
  endfunction

  // Nibble counts added as a tree, to keep the adder chain short. The reduced build has one
  // nibble per group, so the unused ones are held at zero.
  function automatic logic [GROUP_COUNT_W-1:0] group_count(logic [GROUP_W-1:0] bits);
    logic [GROUP_COUNT_W-1:0] nibble[4];
    nibble = '{default: '0};
    for (int n = 0; n < GROUP_W / 4; n++) begin
      nibble[n] = GROUP_COUNT_W'(bits[4*n]) + GROUP_COUNT_W'(bits[4*n+1])
          + (GROUP_COUNT_W'(bits[4*n+2]) + GROUP_COUNT_W'(bits[4*n+3]));
    end
    return (nibble[0] + nibble[1]) + (nibble[2] + nibble[3]);
  endfunction

  qdc_fill_req_t fill_req_q;
  qdc_wq_lookup_t lookup_q;

  // ENTRY STATE
  logic [WQ_DEPTH-1:0] valid_q;
  logic [WQ_DEPTH-1:0] valid_d;
  logic [WQ_DEPTH-1:0] newest_q;  // newest entry of its line
  logic [WQ_DEPTH-1:0] newest_d;
  logic [WQ_DEPTH-1:0] locked_q;  // WR picked, no more merges
  logic [WQ_DEPTH-1:0] locked_d;
  logic [WQ_DEPTH-1:0] wr_sent_q;
  logic [WQ_DEPTH-1:0] wr_sent_d;
  logic [WQ_DEPTH-1:0] buf_read_q;  // WR data read from the buffer
  logic [WQ_DEPTH-1:0] buf_read_d;
  logic [WQ_DEPTH-1:0] fill_busy_q;  // fill requested, not returned
  logic [WQ_DEPTH-1:0] fill_busy_d;
  logic [WQ_DEPTH-1:0] fill_done_q;  // fill bytes merged
  logic [WQ_DEPTH-1:0] fill_done_d;
  logic [WQ_DEPTH-1:0] poison_q;
  logic [WQ_DEPTH-1:0] poison_d;
  logic [WQ_DEPTH-1:0] pred_valid_q;  // predecessor WR not yet sent
  logic [WQ_DEPTH-1:0] pred_valid_d;
  logic [WQ_IDX_W-1:0] pred_q[WQ_DEPTH];
  logic [AXI_STRB_W-1:0] mask_q[WQ_DEPTH];  // host bytes
  logic [AXI_STRB_W-1:0] mask_d[WQ_DEPTH];
  logic [WQ_DEPTH-1:0] full_q;
  logic [WQ_DEPTH-1:0] full_d;
  logic [RQ_DEPTH-1:0] wait_q[WQ_DEPTH];  // reads that must send RD first
  logic [RQ_DEPTH-1:0] wait_d[WQ_DEPTH];
  qdc_dram_addr_t addr_q[WQ_DEPTH];
  logic [PART_W-1:0] part_q[WQ_DEPTH];
  logic [WQ_DEPTH-1:0] foreign_q;  // a read of another partition waits on the entry
  logic [WQ_DEPTH-1:0] foreign_d;
  logic [WQ_DEPTH-1:0] hit;
  logic [WQ_DEPTH-1:0] sched_valid_q;
  logic [WQ_DEPTH-1:0] progress_q;
  logic [GROUP_COUNT_W-1:0] progress_group_q[GROUPS];
  logic [QCOUNT_W-1:0] progress_count_q;
  logic force_write_q;

  // INSTALL
  logic install;
  logic install_ready;
  logic host_install;
  logic scrub_try;
  logic scrub_install;
  qdc_dram_addr_t install_addr;
  logic [PART_W-1:0] install_part;
  logic [AXI_STRB_W-1:0] install_strb;
  logic [WQ_DEPTH-1:0] install_match;
  logic install_merge;
  logic install_alloc;
  logic [WQ_DEPTH-1:0] merge_onehot;
  logic [WQ_DEPTH-1:0] alloc_onehot;
  logic install_pred_valid;
  logic [WQ_IDX_W-1:0] install_match_idx;
  logic alloc_valid_q;
  logic [WQ_IDX_W-1:0] alloc_idx_q;
  logic [WQ_DEPTH-1:0] alloc_free;
  logic alloc_next_valid;
  logic [WQ_DEPTH-1:0] alloc_next_onehot;
  logic [WQ_DEPTH-1:0] alloc_onehot_q;
  logic [WQ_IDX_W-1:0] alloc_next_idx;
  logic [RQ_DEPTH-1:0] alloc_wait;

  // LOOKUP
  logic [WQ_DEPTH-1:0] lookup_match;
  logic [WQ_DEPTH-1:0] lookup_newest;  // newest entry of its line that a read may match
  logic scrub_open_q;  // entry 63 newest, unfilled and without host bytes
  logic scrub_open_d;
  logic [WQ_DEPTH-1:0] scrub_behind_q;  // entry that entry 63 replaced as newest of the line
  logic [WQ_DEPTH-1:0] scrub_behind_d;
  logic scrub_bypass;
  logic scrub_void_q;  // entry 63 dropped, waits only for its fill to end
  logic scrub_void;
  logic [WQ_DEPTH-1:0] scrub_void_onehot;
  logic [WQ_DEPTH-1:0] scrub_void_next;
  logic [WQ_DEPTH-1:0] fill_unneeded;  // every byte from the host, or entry 63 dropped
  logic [RQ_DEPTH-1:0] scrub_bypass_wait;
  logic lookup_forwarded;
  logic [RQ_DEPTH-1:0] lookup_forward_mask;

  // EVENTS
  logic fill_arrival;
  fill_merge_t fill_merge_q;
  logic [AXI_DATA_W-1:0] fill_data_q;
  logic [WQ_DEPTH-1:0] lock_onehot;
  logic [WQ_DEPTH-1:0] wr_issue_onehot;
  logic wr_issue;
  logic [RQ_DEPTH-1:0] rd_issue_onehot;
  logic [WQ_DEPTH-1:0] buf_read_onehot;
  logic fill_return;
  logic [WQ_DEPTH-1:0] fill_return_onehot;
  logic fill_return_full;
  logic fill_return_merge;
  logic [WQ_DEPTH-1:0] fill_abort_onehot;
  logic [WQ_DEPTH-1:0] poison_set;
  logic [WQ_DEPTH-1:0] poison_clear;

  // FATAL PHY ERROR
  logic [WQ_DEPTH-1:0] fatal_fill_stop;
  logic [WQ_DEPTH-1:0] fatal_discard;

  // FILL REQUEST
  logic [NUM_PART-1:0] part_held;  // capped or ACT-limited
  logic [WQ_DEPTH-1:0] entry_held;
  logic fill_withdraw;
  logic [WQ_DEPTH-1:0] fill_withdraw_onehot;
  logic [WQ_DEPTH-1:0] fill_need;
  logic [WQ_DEPTH-1:0] fill_oldest;
  logic fill_take;
  logic fill_load;
  logic [WQ_DEPTH-1:0] fill_load_onehot;
  logic [WQ_IDX_W-1:0] fill_load_idx;

  // FREE
  logic [WQ_DEPTH-1:0] free_ready;
  logic [WQ_DEPTH-1:0] free_pick;
  logic [WQ_DEPTH-1:0] free_onehot;
  logic free_now;
  logic free_pick_valid;
  logic [WQ_IDX_W-1:0] free_idx;
  qdc_wq_release_t release_q;

  // BUFFER AND FORWARD
  logic [WQ_DEPTH-1:0] entry_pinned;
  logic buf_wr_valid;
  logic [WQ_IDX_W-1:0] buf_wr_idx;
  logic [AXI_DATA_W-1:0] buf_wr_data;
  logic [AXI_STRB_W-1:0] buf_wr_byte_mask;
  logic buf_stage_valid;
  logic [WQ_IDX_W-1:0] buf_stage_idx;
  logic buf_rd_en;
  logic [WQ_IDX_W-1:0] buf_rd_idx;
  logic fwd_rd_en;
  logic [WQ_IDX_W-1:0] fwd_rd_idx;
  logic [AXI_DATA_W-1:0] buf_rd_data;
  logic fwd_valid;
  logic [RQ_IDX_W-1:0] fwd_idx;
  logic fwd_err;
  logic enc_valid_q;
  logic enc_poison_q;
  logic poisoned_fill_q;

  // EVENT DECODE
  assign fill_arrival = dec_out_i.valid && (dec_out_i.tag.kind == RTAG_FILL);
  assign fill_return = fill_merge_q.valid;
  assign wr_issue = tc_issue_i[LANE_COL].valid && (tc_issue_i[LANE_COL].cmd == CMD_WR);

  always_comb begin
    lock_onehot          = '0;
    wr_issue_onehot      = '0;
    rd_issue_onehot      = '0;
    buf_read_onehot      = '0;
    fill_return_onehot   = '0;
    fill_abort_onehot    = '0;
    fill_withdraw_onehot = '0;
    if (fill_withdraw) begin
      fill_withdraw_onehot[fill_req_q.wq_idx] = 1'b1;
    end
    if (rq_wq_fill_withdraw_i.valid) begin
      fill_withdraw_onehot[rq_wq_fill_withdraw_i.wq_idx] = 1'b1;
    end
    if (sched_col_pick_i.valid && sched_col_pick_i.write && !phy_fatal_i) begin
      lock_onehot[sched_col_pick_i.idx] = 1'b1;
    end
    if (wr_issue) begin
      wr_issue_onehot[tc_issue_i[LANE_COL].idx] = 1'b1;
    end
    if (tc_issue_i[LANE_COL].valid && (tc_issue_i[LANE_COL].cmd == CMD_RD)
        && (tc_issue_i[LANE_COL].tag.kind == RTAG_HOST)) begin
      rd_issue_onehot[tc_issue_i[LANE_COL].tag.idx] = 1'b1;
    end
    if (phy_wq_wdb_rd_i.valid) begin
      buf_read_onehot[phy_wq_wdb_rd_i.idx] = 1'b1;
    end
    if (fill_return) begin
      fill_return_onehot[fill_merge_q.idx] = 1'b1;
    end
    if (rq_wq_fill_abort_i.valid) begin
      fill_abort_onehot[rq_wq_fill_abort_i.wq_idx] = 1'b1;
    end
  end

  // FILL MERGE REGISTER
  // A fill from the decoder is merged in the next cycle, where it takes the buffer write port.
  // The install stall of that cycle is then known a cycle ahead, so ready comes from this flop.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_merge_q.valid <= 1'b0;
      fill_merge_q.idx   <= '0;
      fill_merge_q.ue    <= 1'b0;
    end else begin
      fill_merge_q.valid <= fill_arrival;
      if (fill_arrival) begin
        fill_merge_q.idx <= dec_out_i.tag.idx;
        fill_merge_q.ue  <= dec_out_i.ue;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_arrival) begin
      fill_data_q <= dec_out_i.data;
    end
  end

  // INSTALL AND LOOKUP MATCH
  // The scrub write-back is a write of its line with no byte enabled, installed in a cycle
  // without a host install. It merges into the line's mergeable entry or takes entry 63, and
  // waits while entry 63 is taken and there is nothing to merge into.
  assign install_ready = !fill_merge_q.valid;
  assign host_install = fe_wq_install_i.valid && install_ready;
  assign scrub_try = scrub_wq_valid_i && !fe_wq_install_i.valid && install_ready && !phy_fatal_i;
  assign scrub_install = scrub_try && (|(install_match & ~locked_q) || !valid_q[WQ_SCRUB_IDX]);
  assign install = host_install || scrub_install;
  assign install_addr = fe_wq_install_i.valid ? fe_wq_install_i.addr : scrub_wq_addr_i;
  assign install_part = fe_wq_install_i.valid ? fe_wq_install_i.part : '0;
  assign install_strb = fe_wq_install_i.valid ? fe_wq_install_i.strb : '0;

  // SCRUB BYPASS
  // A read skips entry 63 while it holds no host byte and its fill has not returned, and goes to
  // the DRAM, whose decoder corrects the line as the fill would. It matches the entry that entry
  // 63 replaced instead, if that is still live. Entry 63 is not exported before its fill returns,
  // so no pick of its WR is in flight, and its WR waits for the read's RD like any wait row.
  // A host write to the line allocates its own entry instead and drops entry 63, because the
  // fill of the new entry corrects the line too and runs at the priority of its partition.
  assign lookup_newest = scrub_open_q ? ((newest_q & ~SCRUB_ONEHOT) | scrub_behind_q) : newest_q;

  always_comb begin
    for (int e = 0; e < WQ_DEPTH; e++) begin
      install_match[e] = valid_q[e] && lookup_newest[e] && (addr_q[e] == install_addr);
      lookup_match[e]  = valid_q[e] && lookup_newest[e] && (addr_q[e] == fe_rq_install_i.addr);
    end
  end

  assign merge_onehot = install ? (install_match & ~locked_q) : '0;
  assign install_merge = |merge_onehot;
  assign install_alloc = install && !install_merge;
  assign install_match_idx = encode(install_match);
  assign install_pred_valid = |(install_match & locked_q & ~wr_sent_q & ~wr_issue_onehot);
  assign lookup_forwarded = |lookup_match;
  assign scrub_void = host_install && scrub_open_q && (addr_q[WQ_SCRUB_IDX] == install_addr);
  assign scrub_void_onehot = scrub_void_q ? SCRUB_ONEHOT : '0;
  assign scrub_void_next = (scrub_void_q || scrub_void) ? SCRUB_ONEHOT : '0;
  assign fill_unneeded = full_q | scrub_void_onehot;
  assign scrub_bypass = fe_rq_install_i.valid && scrub_open_q && !lookup_forwarded
      && (addr_q[WQ_SCRUB_IDX] == fe_rq_install_i.addr);

  always_comb begin
    scrub_bypass_wait = '0;
    if (scrub_bypass) begin
      scrub_bypass_wait[fe_rq_install_i.idx] = 1'b1;
    end
  end

  assign alloc_onehot = !install_alloc ? '0 : (scrub_install ? SCRUB_ONEHOT : alloc_onehot_q);

  // WAIT ROW OF A NEW ENTRY
  // Reads looked up before the allocation that went to DRAM hold the new WR until their RD is
  // sent. The read of the previous lookup still shows pending if it was forwarded, so it is
  // masked here, and a read looked up in this cycle is counted as older.
  always_comb begin
    lookup_forward_mask = '0;
    if (lookup_q.valid && lookup_q.forwarded) begin
      lookup_forward_mask[lookup_q.idx] = 1'b1;
    end
    for (int r = 0; r < RQ_DEPTH; r++) begin
      alloc_wait[r] = rq_wq_pending_i[r] && (rq_wq_addr_i[r] == install_addr);
    end
    alloc_wait &= ~lookup_forward_mask & ~rd_issue_onehot;
    if (fe_rq_install_i.valid && !lookup_forwarded && (fe_rq_install_i.addr == install_addr)) begin
      alloc_wait[fe_rq_install_i.idx] = 1'b1;
    end
  end

  // FATAL PHY ERROR
  // No WR or fill RD is issued after the error. A partial entry gives up its fill as if the fill
  // had been aborted, so reads waiting on it are forwarded with the error. An entry whose WR has
  // not been sent and whose fill is not outstanding leaves through the free pick.
  assign fatal_fill_stop = valid_q & ~full_q & ~fill_busy_q & {WQ_DEPTH{phy_fatal_i}};
  assign fatal_discard = valid_q & ~wr_sent_q & ~wr_issue_onehot & ~fill_busy_q
      & {WQ_DEPTH{phy_fatal_i}};

  // FILL REQUEST PICK
  // A fill takes one of the four internal read indexes, so an entry of a capped or ACT-limited
  // partition asks for none. A request not yet taken is withdrawn here once its partition is
  // held or its entry has been filled by host bytes, and one already taken is withdrawn by the
  // read queue. The scrub write-back in entry 63 belongs to no partition and is never held.
  // Neither is an entry that a read of another partition waits on, because that read would
  // otherwise wait for the writer's next window.
  assign part_held = part_capped_i | part_act_limited_i;

  always_comb begin
    for (int e = 0; e < WQ_DEPTH; e++) begin
      entry_held[e] = part_held[part_q[e]] && (e != WQ_SCRUB_IDX) && !foreign_q[e];
    end
  end

  assign fill_need = valid_q & ~full_q & ~fill_done_q & ~fill_busy_q & ~pred_valid_q & ~entry_held
      & ~scrub_void_onehot & {WQ_DEPTH{!phy_fatal_i}};
  assign fill_take = fill_req_q.valid && rq_wq_fill_ready_i;
  assign fill_withdraw = fill_req_q.valid && !fill_take
      && (entry_held[fill_req_q.wq_idx] || fill_unneeded[fill_req_q.wq_idx]);
  assign fill_load = (|fill_need) && (!fill_req_q.valid || fill_take);
  assign fill_load_onehot = fill_load ? fill_oldest : '0;
  assign fill_load_idx = encode(fill_oldest);

  always_comb begin
    fill_return_full  = |(fill_return_onehot & fill_unneeded);
    fill_return_merge = fill_return && !fill_return_full;
  end

  // FREE PICK
  // An entry leaves after its WR data read, or without a WR after a fatal PHY error, unless a
  // read still waits to be forwarded from it. A read matching it in this cycle pins it, so that
  // free is cancelled.
  assign free_ready = valid_q & (buf_read_q | fatal_discard | (scrub_void_onehot & ~fill_busy_q))
      & ~entry_pinned;

  qdc_find_first #(
      .WIDTH(WQ_DEPTH)
  ) u_free_pick (
      .bits_i (free_ready),
      .valid_o(free_pick_valid),
      .idx_o   (free_idx),
      .onehot_o(free_pick)
  );

  assign free_now = free_pick_valid && !(fe_rq_install_i.valid && |(free_pick & lookup_match));
  assign free_onehot = free_now ? free_pick : '0;

  // NEXT STATE
  always_comb begin
    poison_set   = '0;
    poison_clear = '0;
    for (int e = 0; e < WQ_DEPTH; e++) begin
      if (alloc_onehot[e]) begin
        mask_d[e] = install_strb;
      end else if (merge_onehot[e]) begin
        mask_d[e] = mask_q[e] | install_strb;
      end else begin
        mask_d[e] = mask_q[e];
      end
      full_d[e] = &mask_d[e];
      poison_clear[e] = (alloc_onehot[e] || merge_onehot[e]) && full_d[e];
      poison_set[e] = !fill_unneeded[e] && ((fill_return_onehot[e] && fill_merge_q.ue)
          || fill_abort_onehot[e]);
    end

    valid_d = (valid_q & ~free_onehot) | alloc_onehot;
    newest_d = (newest_q & ~(install_alloc ? install_match : '0) & ~free_onehot
        & ~(scrub_void ? SCRUB_ONEHOT : '0)) | alloc_onehot;
    locked_d = (locked_q | (lock_onehot & valid_q)) & ~alloc_onehot;
    wr_sent_d = (wr_sent_q | wr_issue_onehot) & ~alloc_onehot;
    buf_read_d = (buf_read_q | buf_read_onehot) & ~alloc_onehot;
    fill_busy_d = (fill_busy_q | fill_load_onehot) & ~fill_return_onehot & ~fill_abort_onehot
        & ~fill_withdraw_onehot;
    fill_done_d  = (fill_done_q | ((fill_return_onehot | fill_abort_onehot) & ~full_q)
        | fatal_fill_stop) & ~alloc_onehot;
    poison_d = (poison_q | poison_set) & ~poison_clear & ~alloc_onehot;

    for (int e = 0; e < WQ_DEPTH; e++) begin
      if (alloc_onehot[e]) begin
        pred_valid_d[e] = install_pred_valid;
        wait_d[e] = alloc_wait;
      end else begin
        pred_valid_d[e] = pred_valid_q[e] && !(wr_issue && (pred_q[e] == tc_issue_i[LANE_COL].idx));
        wait_d[e] = wait_q[e] & rq_wq_pending_i & ~rd_issue_onehot;
      end
    end
    wait_d[WQ_SCRUB_IDX] |= scrub_bypass_wait;

    foreign_d = foreign_q & ~alloc_onehot;
    for (int e = 0; e < WQ_DEPTH; e++) begin
      if (fe_rq_install_i.valid && lookup_match[e] && (part_q[e] != fe_rq_install_i.part)) begin
        foreign_d[e] = 1'b1;
      end
    end

    scrub_open_d = valid_d[WQ_SCRUB_IDX] && newest_d[WQ_SCRUB_IDX] && !(|mask_d[WQ_SCRUB_IDX])
        && !fill_done_d[WQ_SCRUB_IDX];
    if (alloc_onehot[WQ_SCRUB_IDX]) begin
      scrub_behind_d = install_match;
    end else begin
      scrub_behind_d = scrub_behind_q & ~free_onehot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q        <= '0;
      newest_q       <= '0;
      locked_q       <= '0;
      wr_sent_q      <= '0;
      buf_read_q     <= '0;
      fill_busy_q    <= '0;
      fill_done_q    <= '0;
      poison_q       <= '0;
      pred_valid_q   <= '0;
      full_q         <= '0;
      foreign_q      <= '0;
      scrub_open_q   <= 1'b0;
      scrub_behind_q <= '0;
      scrub_void_q   <= 1'b0;
    end else begin
      valid_q        <= valid_d;
      newest_q       <= newest_d;
      locked_q       <= locked_d;
      wr_sent_q      <= wr_sent_d;
      buf_read_q     <= buf_read_d;
      fill_busy_q    <= fill_busy_d;
      fill_done_q    <= fill_done_d;
      poison_q       <= poison_d;
      pred_valid_q   <= pred_valid_d;
      full_q         <= full_d;
      foreign_q      <= foreign_d;
      scrub_open_q   <= scrub_open_d;
      scrub_behind_q <= scrub_behind_d;
      scrub_void_q   <= scrub_void_next[WQ_SCRUB_IDX] && !alloc_onehot[WQ_SCRUB_IDX];
    end
  end

  for (genvar e = 0; e < WQ_DEPTH; e++) begin : gen_entry
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        addr_q[e] <= '0;
        part_q[e] <= '0;
        pred_q[e] <= '0;
      end else if (alloc_onehot[e]) begin
        addr_q[e] <= install_addr;
        part_q[e] <= install_part;
        pred_q[e] <= install_match_idx;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mask_q[e] <= '0;
      end else if (alloc_onehot[e] || merge_onehot[e]) begin
        mask_q[e] <= mask_d[e];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[e] <= '0;
      end else begin
        wait_q[e] <= wait_d[e];
      end
    end
  end

  // ALLOCATION INDEX
  // The index offered to the next install is picked a cycle ahead from the entries free now,
  // leaving out the one offered in this cycle.
  assign alloc_free = ~valid_q & HOST_MASK & ~alloc_onehot_q;

  qdc_find_first #(
      .WIDTH(WQ_DEPTH)
  ) u_alloc_pick (
      .bits_i  (alloc_free),
      .valid_o (alloc_next_valid),
      .idx_o   (alloc_next_idx),
      .onehot_o(alloc_next_onehot)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_valid_q  <= 1'b0;
      alloc_idx_q    <= '0;
      alloc_onehot_q <= '0;
    end else if ((install_alloc && !scrub_install) || !alloc_valid_q) begin
      alloc_valid_q  <= alloc_next_valid;
      alloc_idx_q    <= alloc_next_idx;
      alloc_onehot_q <= alloc_next_onehot;
    end
  end

  // FILL REQUEST REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_req_q <= '0;
    end else if (fill_load) begin
      fill_req_q <= '{
          valid: 1'b1,
          wq_idx: fill_load_idx,
          part: part_q[fill_load_idx],
          addr: addr_q[fill_load_idx]
      };
    end else if (fill_take || fill_withdraw) begin
      fill_req_q.valid <= 1'b0;
    end
  end

  // LOOKUP RESULT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_q <= '0;
    end else begin
      lookup_q.valid <= fe_rq_install_i.valid;
      if (fe_rq_install_i.valid) begin
        lookup_q.idx       <= fe_rq_install_i.idx;
        lookup_q.forwarded <= lookup_forwarded;
      end
    end
  end

  // WRITES THAT CAN MAKE PROGRESS
  // A capped partition's write cannot, and neither can an ACT-limited partition's write unless
  // its row is open and its data complete, since it can take no PRE, ACT or fill. A new entry's
  // row is not yet looked up, so it counts as a miss for one cycle.
  logic [WQ_DEPTH-1:0] progress_held;

  always_comb begin
    for (int e = 0; e < WQ_DEPTH; e++) begin
      logic [PART_W-1:0] part;
      part = alloc_onehot[e] ? install_part : part_q[e];
      progress_held[e] = (e != WQ_SCRUB_IDX) && (part_capped_i[part]
          || (part_act_limited_i[part]
              && (alloc_onehot[e] || !hit[e] || !(full_q[e] || fill_done_q[e]))));
    end
  end

  // SCHEDULER EXPORTS
  // Exports take the next state, so an issue event shows in the cycle after it. A new entry
  // is exported one cycle after its allocation, to keep the install match off this path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_valid_q    <= '0;
      progress_q       <= '0;
      progress_group_q <= '{default: '0};
      progress_count_q <= '0;
      force_write_q    <= 1'b0;
    end else begin
      for (int e = 0; e < WQ_DEPTH; e++) begin
        sched_valid_q[e] <= valid_q[e] && !wr_sent_d[e] && (full_d[e] || fill_done_d[e])
            && !fill_busy_d[e] && !pred_valid_d[e] && !(|wait_d[e]) && !phy_fatal_i
            && !scrub_void_next[e];
        progress_q[e] <= valid_d[e] && !wr_sent_d[e] && !pred_valid_d[e] && !scrub_void_next[e]
            && !progress_held[e];
      end
      for (int g = 0; g < GROUPS; g++) begin
        progress_group_q[g] <= group_count(progress_q[g*GROUP_W+:GROUP_W]);
      end
      progress_count_q <= QCOUNT_W'(progress_group_q[0]) + QCOUNT_W'(progress_group_q[1])
          + QCOUNT_W'(progress_group_q[2]) + QCOUNT_W'(progress_group_q[3]);
      force_write_q <= |(entry_pinned & ~full_q & ~fill_done_q & pred_valid_q);
    end
  end

  always_comb begin
    for (int e = 0; e < WQ_DEPTH; e++) begin
      wq_sched_entry_o[e] = '{
          valid: sched_valid_q[e],
          hit: hit[e],
          bank: bank_of(addr_q[e]),
          row: addr_q[e].row,
          col: addr_q[e].col,
          part: part_q[e],
          tag: '0
      };
    end
  end

  // ROW HIT
  qdc_row_hit #(
      .DEPTH(WQ_DEPTH)
  ) u_row_hit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tc_issue_i        (tc_issue_i),
      .tc_bank_state_i   (tc_bank_state_i),
      .load_i            (alloc_onehot),
      .load_addr_i       (install_addr),
      .load_second_i     ('0),
      .load_second_addr_i('0),
      .entry_addr_i      (addr_q),
      .hit_o             (hit)
  );

  // AGE
  qdc_age_matrix #(
      .DEPTH(WQ_DEPTH)
  ) u_age_matrix (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .valid_i          (valid_q),
      .part_i           (part_q),
      .first_alloc_i    (install_alloc),
      .first_idx_i      (scrub_install ? WQ_IDX_W'(WQ_SCRUB_IDX) : alloc_idx_q),
      .first_part_i     (install_part),
      .second_alloc_i   (1'b0),
      .second_idx_i     ('0),
      .second_part_i    ('0),
      .request_i        (fill_need),
      .oldest_o         (fill_oldest),
      .older_same_part_o(wq_sched_older_same_part_o)
  );

  // FORWARDING
  qdc_wq_forward u_forward (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .lookup_valid_i   (fe_rq_install_i.valid && lookup_forwarded),
      .lookup_read_i    (fe_rq_install_i.idx),
      .lookup_entry_i   (lookup_match),
      .entry_ready_i    (valid_q & (full_q | fill_done_q)),
      .entry_poison_i   (poison_q),
      .phy_fatal_i      (phy_fatal_i),
      .buf_busy_i       (phy_wq_wdb_rd_i.valid),
      .buf_write_valid_i(buf_stage_valid),
      .buf_write_idx_i  (buf_stage_idx),
      .rb_wq_fwd_ready_i(rb_wq_fwd_ready_i),
      .entry_pinned_o   (entry_pinned),
      .buf_rd_en_o      (fwd_rd_en),
      .buf_rd_idx_o     (fwd_rd_idx),
      .fwd_valid_o      (fwd_valid),
      .fwd_idx_o        (fwd_idx),
      .fwd_err_o        (fwd_err)
  );

  // WRITE DATA BUFFER
  always_comb begin
    buf_wr_valid = fill_return_merge || host_install;
    if (fill_return_merge) begin
      buf_wr_idx       = fill_merge_q.idx;
      buf_wr_data      = fill_data_q;
      buf_wr_byte_mask = '0;
      for (int e = 0; e < WQ_DEPTH; e++) begin
        if (fill_return_onehot[e]) begin
          buf_wr_byte_mask = ~mask_q[e];
        end
      end
    end else begin
      buf_wr_idx       = install_merge ? install_match_idx : alloc_idx_q;
      buf_wr_data      = fe_wq_install_i.data;
      buf_wr_byte_mask = fe_wq_install_i.strb;
    end
    buf_rd_en  = phy_wq_wdb_rd_i.valid || fwd_rd_en;
    buf_rd_idx = phy_wq_wdb_rd_i.valid ? phy_wq_wdb_rd_i.idx : fwd_rd_idx;
  end

  qdc_wdata_buf u_wdata_buf (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_valid_i    (buf_wr_valid),
      .wr_idx_i      (buf_wr_idx),
      .wr_data_i     (buf_wr_data),
      .wr_byte_mask_i(buf_wr_byte_mask),
      .rd_en_i       (buf_rd_en),
      .rd_idx_i      (buf_rd_idx),
      .wr_valid_o    (buf_stage_valid),
      .wr_idx_o      (buf_stage_idx),
      .rd_data_o     (buf_rd_data)
  );

  // OUTPUT FLOPS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_valid_q     <= 1'b0;
      enc_poison_q    <= 1'b0;
      release_q       <= '0;
      poisoned_fill_q <= 1'b0;
    end else begin
      enc_valid_q <= phy_wq_wdb_rd_i.valid;
      if (phy_wq_wdb_rd_i.valid) begin
        enc_poison_q <= poison_q[phy_wq_wdb_rd_i.idx];
      end
      release_q.free_valid  <= free_now && (free_idx != WQ_IDX_W'(WQ_SCRUB_IDX));
      release_q.free_part   <= part_q[free_idx];
      release_q.merge_valid <= install_merge && host_install;
      release_q.merge_part  <= fe_wq_install_i.part;
      poisoned_fill_q       <= |poison_set && !phy_fatal_i;
    end
  end

  assign wq_fe_install_ready_o = install_ready;
  assign wq_scrub_accept_o = scrub_install;
  assign wq_rq_lookup_o = lookup_q;
  assign wq_rq_fill_req_o = fill_req_q;
  assign wq_rq_fill_full_o = fill_unneeded;
  assign wq_rq_fill_foreign_o = foreign_q;
  assign wq_enc_data_o = '{valid: enc_valid_q, poison: enc_poison_q, data: buf_rd_data};
  assign wq_rb_fwd_o = '{valid: fwd_valid, idx: fwd_idx, err: fwd_err, data: buf_rd_data};
  assign wq_sched_progress_count_o = progress_count_q;
  assign wq_sched_force_write_o = force_write_q;
  assign wq_fe_release_o = release_q;
  assign wq_regs_poisoned_fill_o = poisoned_fill_q;

endmodule
