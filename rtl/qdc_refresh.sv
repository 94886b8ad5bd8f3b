// Bring-up precharge, postponed and pulled-in refresh per rank or bank set, and RFM sequencing.
module qdc_refresh
  import qdc_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Only enable, tRC, tRFC, tRFCsb, tREFI, the rank count and the refresh fields are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  qdc_cfg_t                        cfg_i,
    input  qdc_issue_t                      tc_issue_i           [NUM_LANE],
    input  qdc_bank_state_t                 tc_bank_state_i      [NUM_BANK],
    input  qdc_sched_entry_t                rq_sched_entry_i     [RQ_DEPTH],
    input  qdc_sched_entry_t                wq_sched_entry_i     [WQ_DEPTH],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [NUM_PART-1:0] part_urgent_i,
    input  logic             [NUM_BANK-1:0] rh_ref_rfm_pending_i,
    output qdc_maint_req_t                  ref_tc_maint_o,
    output logic             [NUM_BANK-1:0] ref_sched_block_o,
    output logic                            ref_sched_init_done_o
);

  // Refresh units are indexed {rank, ba}. In all-bank mode only the units with ba 0 refresh,
  // each standing for its whole rank, and every unit can still run an RFMsb of its bank set.
  localparam int unsigned NUM_UNIT = NUM_RANK * NUM_BA;
  localparam int unsigned UNIT_W = RANK_W + BA_W;
  localparam int unsigned OWED_W = 5;
  localparam int unsigned COOL_W = TRFC_W - SLOT_W + 1;
  localparam int unsigned WAIT_W = TCK_W - SLOT_W + 1;

  // The tracker clears a pending bit in the cycle after it sees the RFM, and this unit registers
  // the bits twice more, so pending bits are ignored for this many cycles after an RFM issues.
  // One cycle is margin for a tracker that takes a cycle longer.
  localparam int unsigned RFM_HOLDOFF = 4;
  localparam int unsigned HOLDOFF_W = $clog2(RFM_HOLDOFF + 1);

  // A sequence that is not urgent lets the reads queued for its banks when it starts go first,
  // for at most this many cycles, and only then blocks the banks.
  localparam int unsigned DRAIN_MAX = 32;
  localparam int unsigned DRAIN_W = $clog2(DRAIN_MAX + 1);

  // Banks covered by an all-bank command of a rank or a bank-set command of a set.
  function automatic logic [NUM_BANK-1:0] cover_banks(
      input logic all_bank, input logic [RANK_W-1:0] rank, input logic [BA_W-1:0] ba);
    logic [NUM_BANK-1:0] banks;
    for (int unsigned bank = 0; bank < NUM_BANK; bank++) begin
      banks[bank] = (bank[BANK_W-1-:RANK_W] == rank) && (all_bank || (bank[BA_W-1:0] == ba));
    end
    return banks;
  endfunction

  // MAINTENANCE LANE FEEDBACK
  // tc_issue shows in cycle n + 1 what the timing checker took from the request of cycle n, so the
  // request is kept for one more cycle to be compared.
  qdc_maint_req_t maint_q;
  qdc_maint_req_t maint_d;
  qdc_maint_req_t sent_q;
  logic           maint_issued;
  logic           enable;

  assign enable = cfg_i.enable;
  assign maint_issued = sent_q.valid && tc_issue_i[LANE_MAINT].valid &&
      (tc_issue_i[LANE_MAINT].cmd == sent_q.cmd) && (tc_issue_i[LANE_MAINT].rank == sent_q.rank) &&
      (tc_issue_i[LANE_MAINT].bg == sent_q.bg) && (tc_issue_i[LANE_MAINT].ba == sent_q.ba);

  // INIT SEQUENCE
  typedef enum logic [1:0] {
    INIT_OFF,
    INIT_WAIT,
    INIT_PRECHARGE,
    INIT_DONE
  } init_state_e;

  init_state_e              init_state_q;
  init_state_e              init_state_d;
  logic        [RANK_W-1:0] init_rank_q;
  logic        [RANK_W-1:0] init_rank_d;
  logic        [WAIT_W-1:0] init_wait_q;
  logic        [WAIT_W-1:0] init_wait_d;
  logic        [   TCK_W:0] trc_round_up;
  logic                     init_pre_issued;
  logic                     init_last_rank;
  logic                     init_done_q;

  assign trc_round_up = {1'b0, cfg_i.tim.t_rc} + (TCK_W + 1)'(SLOTS - 1);
  assign init_pre_issued = maint_issued && (init_state_q == INIT_PRECHARGE);
  assign init_last_rank = !cfg_i.map.two_ranks || (init_rank_q == RANK_W'(NUM_RANK - 1));

  always_comb begin
    init_state_d = init_state_q;
    init_rank_d  = init_rank_q;
    init_wait_d  = init_wait_q;
    unique case (init_state_q)
      INIT_OFF: begin
        init_rank_d  = '0;
        init_wait_d  = WAIT_W'(trc_round_up >> SLOT_W);
        init_state_d = INIT_WAIT;
      end
      INIT_WAIT: begin
        init_wait_d = init_wait_q - 1'b1;
        if (init_wait_q == '0) init_state_d = INIT_PRECHARGE;
      end
      INIT_PRECHARGE: begin
        if (init_pre_issued) begin
          if (init_last_rank) begin
            init_state_d = INIT_DONE;
          end else begin
            init_rank_d = init_rank_q + 1'b1;
          end
        end
      end
      INIT_DONE: ;
      default:   init_state_d = INIT_OFF;
    endcase
    if (!enable) init_state_d = INIT_OFF;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_state_q <= INIT_OFF;
      init_rank_q  <= '0;
      init_wait_q  <= '0;
      init_done_q  <= 1'b0;
    end else begin
      init_state_q <= init_state_d;
      init_rank_q  <= init_rank_d;
      init_wait_q  <= init_wait_d;
      init_done_q  <= (init_state_d == INIT_DONE);
    end
  end

  // MODES
  // Sampled in every cycle of INIT_OFF, so the values frozen are those of the cycle ENABLE rose.
  logic same_bank_q;
  logic rfm_all_bank_q;
  logic mode_en;

  assign mode_en = (init_state_q == INIT_OFF);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      same_bank_q    <= 1'b0;
      rfm_all_bank_q <= 1'b0;
    end else if (mode_en) begin
      same_bank_q    <= cfg_i.refresh.same_bank;
      rfm_all_bank_q <= cfg_i.refresh.rfm_all_bank;
    end
  end

  // QUEUED REQUESTS PER BANK
  logic [NUM_BANK-1:0] queued_q;
  logic [NUM_BANK-1:0] queued_d;
  logic [NUM_BANK-1:0] urgent_read_q;
  logic [NUM_BANK-1:0] urgent_read_d;
  logic [NUM_BANK-1:0] pending_q;

  always_comb begin
    queued_d      = '0;
    urgent_read_d = '0;
    for (int unsigned entry = 0; entry < RQ_DEPTH; entry++) begin
      if (rq_sched_entry_i[entry].valid) begin
        queued_d[rq_sched_entry_i[entry].bank] = 1'b1;
        if (part_urgent_i[rq_sched_entry_i[entry].part]) begin
          urgent_read_d[rq_sched_entry_i[entry].bank] = 1'b1;
        end
      end
    end
    for (int unsigned entry = 0; entry < WQ_DEPTH; entry++) begin
      if (wq_sched_entry_i[entry].valid) queued_d[wq_sched_entry_i[entry].bank] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q      <= '0;
      urgent_read_q <= '0;
      pending_q     <= '0;
    end else begin
      queued_q      <= queued_d;
      urgent_read_q <= urgent_read_d;
      pending_q     <= rh_ref_rfm_pending_i;
    end
  end

  // PER-UNIT VIEWS
  // Registered once more, which keeps the bank reductions out of the job choice.
  logic [NUM_UNIT-1:0] unit_active;
  logic [NUM_UNIT-1:0] unit_queued_q;
  logic [NUM_UNIT-1:0] unit_queued_d;
  logic [NUM_UNIT-1:0] unit_urgent_read_q;
  logic [NUM_UNIT-1:0] unit_urgent_read_d;
  logic [NUM_UNIT-1:0] unit_rfm_q;
  logic [NUM_UNIT-1:0] unit_rfm_d;

  always_comb begin
    for (int unsigned unit = 0; unit < NUM_UNIT; unit++) begin
      logic [RANK_W-1:0] rank;
      logic [BA_W-1:0] ba;
      logic rank_active;
      logic [NUM_BANK-1:0] ref_banks;
      logic [NUM_BANK-1:0] rfm_banks;
      {rank, ba} = UNIT_W'(unit);
      rank_active = (rank == '0) || cfg_i.map.two_ranks;
      ref_banks = cover_banks(!same_bank_q, rank, ba);
      rfm_banks = cover_banks(rfm_all_bank_q, rank, ba);

      unit_active[unit] = rank_active && (same_bank_q || (ba == '0));
      unit_queued_d[unit] = |(queued_q & ref_banks);
      unit_urgent_read_d[unit] = |(urgent_read_q & ref_banks);
      unit_rfm_d[unit] = rank_active && (!rfm_all_bank_q || (ba == '0)) && |(pending_q & rfm_banks);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_queued_q      <= '0;
      unit_urgent_read_q <= '0;
      unit_rfm_q         <= '0;
    end else begin
      unit_queued_q      <= unit_queued_d;
      unit_urgent_read_q <= unit_urgent_read_d;
      unit_rfm_q         <= unit_rfm_d;
    end
  end

  // INTERVAL TIMER
  // Counts DRAM clocks to the next tREFI boundary. The tick cycle reloads tREFI less the clocks
  // already spent, so no fraction of a cycle is lost over many intervals. Every unit counts from
  // the same boundaries, which the device's refresh bounds also use.
  localparam int unsigned TICK_LOW_W = SLOT_W + 1;
  localparam int unsigned PHASE_W = 3;
  localparam int unsigned PHASE_SHIFT = 3;  // eight phase steps per interval
  localparam int unsigned STEP_W = TREFI_W - PHASE_SHIFT;

  logic [TREFI_W-1:0] refi_left_q;
  logic [TREFI_W-1:0] refi_left_d;
  logic               refi_tick;

  assign refi_tick = (refi_left_q[TREFI_W-1:TICK_LOW_W] == '0) &&
      (refi_left_q[TICK_LOW_W-1:0] <= TICK_LOW_W'(SLOTS));

  always_comb begin
    if (!init_done_q) begin
      refi_left_d = cfg_i.tim.t_refi;
    end else if (refi_tick) begin
      refi_left_d = cfg_i.tim.t_refi - TREFI_W'(TICK_LOW_W'(SLOTS) - refi_left_q[TICK_LOW_W-1:0]);
    end else begin
      refi_left_d = refi_left_q - TREFI_W'(SLOTS);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refi_left_q <= '0;
    end else begin
      refi_left_q <= refi_left_d;
    end
  end

  // INTERVAL PHASE
  // Eighths of the interval since the last boundary, in steps of whole cycles. Unit {rank, ba}
  // takes its refresh at the budget from phase 4 x rank + ba on, so the sets of same-bank mode
  // take turns over the interval and the ranks of all-bank mode are half an interval apart.
  logic [  STEP_W-1:0] step_left_q;
  logic [ PHASE_W-1:0] phase_q;
  logic [  STEP_W-1:0] step_cycles;
  logic                step_done;
  logic [NUM_UNIT-1:0] unit_slot_reached;

  assign unit_slot_reached = ~({NUM_UNIT{1'b1}} << ({1'b0, phase_q} + 1'b1));
  assign step_cycles = STEP_W'(cfg_i.tim.t_refi >> (PHASE_SHIFT + SLOT_W));
  assign step_done = (step_left_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_left_q <= '0;
      phase_q     <= '0;
    end else if (!init_done_q || refi_tick) begin
      step_left_q <= step_cycles;
      phase_q     <= '0;
    end else if (step_done) begin
      step_left_q <= step_cycles;
      if (phase_q != '1) phase_q <= phase_q + 1'b1;
    end else begin
      step_left_q <= step_left_q - 1'b1;
    end
  end

  // OWED COUNTS
  // The counts themselves are read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [NUM_UNIT-1:0][OWED_W-1:0] unit_owed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [NUM_UNIT-1:0]             unit_urgent;
  logic        [NUM_UNIT-1:0]             unit_at_budget;
  logic        [NUM_UNIT-1:0]             unit_pull_ok;
  logic        [NUM_UNIT-1:0]             unit_cooling;
  logic        [NUM_UNIT-1:0]             unit_refreshed;
  logic        [NUM_UNIT-1:0]             unit_cool_load;
  logic        [  COOL_W-1:0]             cool_all_bank;
  logic        [  COOL_W-1:0]             cool_same_bank;
  logic                                   counting;

  assign counting = init_done_q;
  assign cool_all_bank = COOL_W'(({1'b0, cfg_i.tim.t_rfc} + (TRFC_W + 1)'(SLOTS - 1)) >> SLOT_W);
  assign cool_same_bank = COOL_W'(({1'b0, cfg_i.tim.t_rfcsb} + (TRFC_W + 1)'(SLOTS - 1)) >> SLOT_W);

  // Every REF and RFM on the maintenance lane comes from this unit, so the issued command alone
  // says which units it serves.
  logic issued_refresh_type;
  logic issued_all_bank;

  assign issued_refresh_type = tc_issue_i[LANE_MAINT].valid &&
      (tc_issue_i[LANE_MAINT].cmd inside {CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB});
  assign issued_all_bank = tc_issue_i[LANE_MAINT].cmd inside {CMD_REFAB, CMD_RFMAB};

  always_comb begin
    for (int unsigned unit = 0; unit < NUM_UNIT; unit++) begin
      logic [RANK_W-1:0] rank;
      logic [  BA_W-1:0] ba;
      {rank, ba} = UNIT_W'(unit);
      unit_refreshed[unit] = issued_refresh_type && (tc_issue_i[LANE_MAINT].rank == rank) &&
          (tc_issue_i[LANE_MAINT].cmd inside {CMD_REFAB, CMD_REFSB}) &&
          (tc_issue_i[LANE_MAINT].ba == ba);
      unit_cool_load[unit] = issued_refresh_type && (tc_issue_i[LANE_MAINT].rank == rank) &&
          (issued_all_bank || !same_bank_q || (tc_issue_i[LANE_MAINT].ba == ba));
    end
  end

  for (genvar unit = 0; unit < NUM_UNIT; unit++) begin : gen_unit
    qdc_refresh_owed u_owed (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .hold_i        (!counting || !unit_active[unit]),
        .active_i      (unit_active[unit]),
        .tick_i        (refi_tick),
        .slot_reached_i(unit_slot_reached[unit]),
        .postpone_max_i(cfg_i.refresh.postpone_max),
        .pullin_max_i  (cfg_i.refresh.pullin_max),
        .refreshed_i   (unit_refreshed[unit]),
        .cool_load_i   (unit_cool_load[unit]),
        .cool_cycles_i (issued_all_bank ? cool_all_bank : cool_same_bank),
        .owed_o        (unit_owed[unit]),
        .urgent_o      (unit_urgent[unit]),
        .at_budget_o   (unit_at_budget[unit]),
        .pull_ok_o     (unit_pull_ok[unit]),
        .cooling_o     (unit_cooling[unit])
    );
  end

  // RFM AHEAD OF A DUE REFRESH
  // An urgent refresh must issue before the next boundary. An RFM may go ahead of it only while
  // the refresh still fits after the RFM's tRFC or tRFCsb, checked for every unit whose banks
  // the RFM covers. The margin leaves room for the refreshes of a rank queued behind one RFMab.
  localparam int unsigned RFM_MARGIN = 24 * SLOTS;  // DRAM clocks

  logic                fits_after_all_bank_q;
  logic                fits_after_same_bank_q;
  logic [NUM_UNIT-1:0] late_after_all_bank;
  logic [NUM_UNIT-1:0] late_after_same_bank;
  logic [NUM_UNIT-1:0] rfm_late;  // the RFM would make a covered refresh late
  logic [NUM_UNIT-1:0] rfm_late_own;  // the unit's own refresh would be late

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fits_after_all_bank_q  <= 1'b0;
      fits_after_same_bank_q <= 1'b0;
    end else begin
      fits_after_all_bank_q <= {1'b0, refi_left_d} >
          (TREFI_W + 1)'(cfg_i.tim.t_rfc) + (TREFI_W + 1)'(RFM_MARGIN);
      fits_after_same_bank_q <= {1'b0, refi_left_d} >
          (TREFI_W + 1)'(cfg_i.tim.t_rfcsb) + (TREFI_W + 1)'(RFM_MARGIN);
    end
  end

  assign late_after_all_bank = unit_urgent & {NUM_UNIT{!fits_after_all_bank_q}};
  assign late_after_same_bank = unit_urgent & {NUM_UNIT{!fits_after_same_bank_q}};

  always_comb begin
    for (int unsigned unit = 0; unit < NUM_UNIT; unit++) begin
      logic [RANK_W-1:0] rank;
      logic [  BA_W-1:0] ba;
      logic [NUM_UNIT-1:0] late;
      {rank, ba} = UNIT_W'(unit);
      late = rfm_all_bank_q ? late_after_all_bank : late_after_same_bank;
      rfm_late[unit] = 1'b0;
      for (int unsigned other = 0; other < NUM_UNIT; other++) begin
        logic [RANK_W-1:0] other_rank;
        logic [  BA_W-1:0] other_ba;
        {other_rank, other_ba} = UNIT_W'(other);
        if (other_rank == rank && (rfm_all_bank_q || !same_bank_q || other_ba == ba)) begin
          rfm_late[unit] |= late[other];
        end
      end
      rfm_late_own[unit] = late[unit];
    end
  end

  // SEQUENCE START
  // Each unit runs its own sequence, so sequences of different ranks and bank sets overlap. An
  // urgent refresh goes ahead of an RFM of the same unit, and an RFM ahead of a refresh that is
  // only at its budget or idle. An RFM sequence whose own refresh turns late becomes a refresh
  // sequence, and one that would delay another unit's late refresh waits off the lane.
  typedef enum logic [1:0] {
    SEQ_IDLE,
    SEQ_DRAIN,
    SEQ_HOLD
  } seq_state_e;

  seq_state_e [ NUM_UNIT-1:0] seq_state_q;
  seq_state_e [ NUM_UNIT-1:0] seq_state_d;
  logic       [ NUM_UNIT-1:0] seq_rfm_q;
  logic       [ NUM_UNIT-1:0] seq_start;
  logic       [ NUM_UNIT-1:0] seq_start_rfm;
  logic       [ NUM_UNIT-1:0] seq_done;
  logic       [ NUM_UNIT-1:0] want_rfm;
  logic       [ NUM_UNIT-1:0] rfm_ok;
  logic       [ NUM_UNIT-1:0] want_refresh;
  logic       [HOLDOFF_W-1:0] holdoff_q;

  // While one rank is held or in its tRFC, the queues can fill with its requests, so the other
  // rank looks idle. In all-bank mode an idle refresh therefore waits for the other rank.
  logic [NUM_RANK-1:0] rank_busy;
  logic [NUM_UNIT-1:0] other_rank_busy;

  always_comb begin
    for (int unsigned rank = 0; rank < NUM_RANK; rank++) begin
      rank_busy[rank] = 1'b0;
      for (int unsigned ba = 0; ba < NUM_BA; ba++) begin
        rank_busy[rank] |= (seq_state_q[NUM_BA*rank+ba] != SEQ_IDLE) || unit_cooling[NUM_BA*rank+ba];
      end
    end
    for (int unsigned unit = 0; unit < NUM_UNIT; unit++) begin
      other_rank_busy[unit] = !same_bank_q &&
          |(rank_busy & ~(NUM_RANK'(1) << (unit / NUM_BA)));
    end
  end

  assign want_rfm = (holdoff_q == '0) ? unit_rfm_q : '0;
  assign rfm_ok = want_rfm & ~rfm_late;
  assign want_refresh = unit_urgent | unit_at_budget |
      (unit_pull_ok & ~unit_queued_q & ~unit_cooling & ~other_rank_busy);

  always_comb begin
    for (int unsigned unit = 0; unit < NUM_UNIT; unit++) begin
      seq_start[unit] = counting && (seq_state_q[unit] == SEQ_IDLE) &&
          (want_refresh[unit] || rfm_ok[unit]);
      seq_start_rfm[unit] = rfm_ok[unit] && !unit_urgent[unit];
    end
  end

  function automatic logic unit_all_bank(input logic rfm, input logic same_bank,
                                         input logic rfm_all_bank);
    return rfm ? rfm_all_bank : !same_bank;
  endfunction

  // BANKS OF EACH UNIT
  logic [NUM_UNIT-1:0][NUM_BANK-1:0] start_banks;
  logic [NUM_UNIT-1:0][NUM_BANK-1:0] seq_banks;
  logic [NUM_UNIT-1:0]               seq_open;
  logic [NUM_BANK-1:0]               bank_open;

  always_comb begin
    for (int unsigned bank = 0; bank < NUM_BANK; bank++) begin
      bank_open[bank] = tc_bank_state_i[bank].open;
    end
    for (int unsigned unit = 0; unit < NUM_UNIT; unit++) begin
      logic [RANK_W-1:0] rank;
      logic [  BA_W-1:0] ba;
      {rank, ba} = UNIT_W'(unit);
      start_banks[unit] =
          cover_banks(unit_all_bank(seq_start_rfm[unit], same_bank_q, rfm_all_bank_q), rank, ba);
      seq_banks[unit] =
          cover_banks(unit_all_bank(seq_rfm_q[unit], same_bank_q, rfm_all_bank_q), rank, ba);
      seq_open[unit] = |(bank_open & seq_banks[unit]);
    end
  end

  // DRAIN
  // Reads queued for the unit's banks when the sequence starts are recorded, and the hold begins
  // once none of them still waits for a command. Reads of banks that are already blocked cannot
  // go, so they are not waited for.
  logic [NUM_BANK-1:0]               block_q;
  logic [RQ_DEPTH-1:0]               read_waiting;
  logic [NUM_UNIT-1:0][RQ_DEPTH-1:0] read_in_unit;
  logic [NUM_UNIT-1:0][RQ_DEPTH-1:0] read_in_seq;
  logic [NUM_UNIT-1:0][RQ_DEPTH-1:0] drain_q;
  logic [NUM_UNIT-1:0][RQ_DEPTH-1:0] drain_d;
  logic [NUM_UNIT-1:0][ DRAIN_W-1:0] drain_left_q;
  logic [NUM_UNIT-1:0]               drain_over;

  always_comb begin
    for (int unsigned entry = 0; entry < RQ_DEPTH; entry++) begin
      read_waiting[entry] = rq_sched_entry_i[entry].valid &&
          part_urgent_i[rq_sched_entry_i[entry].part] &&
          !block_q[rq_sched_entry_i[entry].bank] &&
          !rh_ref_rfm_pending_i[rq_sched_entry_i[entry].bank];
      for (int unsigned unit = 0; unit < NUM_UNIT; unit++) begin
        read_in_unit[unit][entry] = start_banks[unit][rq_sched_entry_i[entry].bank];
        read_in_seq[unit][entry]  = seq_banks[unit][rq_sched_entry_i[entry].bank];
      end
    end
    for (int unsigned unit = 0; unit < NUM_UNIT; unit++) begin
      drain_d[unit] = seq_start[unit] ? read_in_unit[unit] & read_waiting :
          drain_q[unit] & read_waiting & read_in_seq[unit];
      drain_over[unit] = (drain_q[unit] & read_waiting & read_in_seq[unit]) == '0 ||
          drain_left_q[unit] == '0 || unit_urgent[unit];
    end
  end

  // SEQUENCE STATE
  // A sequence ends when its REF or RFM shows on tc_issue. The timing checker holds the banks
  // for tRFC or tRFCsb from there.
  logic [UNIT_W-1:0] req_unit_q;
  logic [UNIT_W-1:0] sent_unit_q;
  logic              maint_issued_ref;

  assign maint_issued_ref = maint_issued &&
      (sent_q.cmd inside {CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB});

  always_comb begin
    for (int unsigned unit = 0; unit < NUM_UNIT; unit++) begin
      seq_done[unit] = maint_issued_ref && (sent_unit_q == UNIT_W'(unit)) &&
          (seq_state_q[unit] == SEQ_HOLD);
      seq_state_d[unit] = seq_state_q[unit];
      unique case (seq_state_q[unit])
        SEQ_IDLE: begin
          if (seq_start[unit]) begin
            seq_state_d[unit] = (drain_d[unit] == '0 || unit_urgent[unit]) ? SEQ_HOLD : SEQ_DRAIN;
          end
        end
        SEQ_DRAIN: if (drain_over[unit]) seq_state_d[unit] = SEQ_HOLD;
        SEQ_HOLD:  if (seq_done[unit]) seq_state_d[unit] = SEQ_IDLE;
        default:   seq_state_d[unit] = SEQ_IDLE;
      endcase
      if (!counting) seq_state_d[unit] = SEQ_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_state_q  <= {NUM_UNIT{SEQ_IDLE}};
      seq_rfm_q    <= '0;
      drain_q      <= '0;
      drain_left_q <= '0;
      holdoff_q    <= '0;
    end else begin
      seq_state_q <= seq_state_d;
      drain_q     <= drain_d;
      for (int unsigned unit = 0; unit < NUM_UNIT; unit++) begin
        if (seq_start[unit]) begin
          seq_rfm_q[unit]    <= seq_start_rfm[unit];
          drain_left_q[unit] <= DRAIN_W'(DRAIN_MAX);
        end else begin
          if (rfm_late_own[unit]) begin
            seq_rfm_q[unit] <= 1'b0;
          end
          if (drain_left_q[unit] != '0) begin
            drain_left_q[unit] <= drain_left_q[unit] - 1'b1;
          end
        end
      end
      if (maint_issued_ref && (sent_q.cmd inside {CMD_RFMAB, CMD_RFMSB})) begin
        holdoff_q <= HOLDOFF_W'(RFM_HOLDOFF);
      end else if (holdoff_q != '0) begin
        holdoff_q <= holdoff_q - 1'b1;
      end
    end
  end

  // BLOCK
  // A held unit's banks are blocked from the cycle after its hold begins until its command shows
  // on tc_issue. Urgent units are blocked from the cycle after their count passes POSTPONE_MAX.
  logic [NUM_BANK-1:0] block_d;

  always_comb begin
    block_d = '0;
    for (int unsigned unit = 0; unit < NUM_UNIT; unit++) begin
      logic [RANK_W-1:0] rank;
      logic [  BA_W-1:0] ba;
      {rank, ba} = UNIT_W'(unit);
      if (seq_state_d[unit] == SEQ_HOLD) begin
        block_d |= seq_start[unit] ? start_banks[unit] : seq_banks[unit];
      end
      if (unit_urgent[unit] && !unit_refreshed[unit]) begin
        block_d |= cover_banks(!same_bank_q, rank, ba);
      end
    end
    if (!counting || !enable) block_d = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_q <= '0;
    end else begin
      block_q <= block_d;
    end
  end

  // LANE CHOICE
  // Held units take turns on the maintenance lane, one request a cycle, starting after the unit
  // that had the lane last. Units without a read of an urgent partition go first. A unit asks for
  // PREab or PREsb while one of its banks is open and for its REF or RFM once all are closed.
  logic [  NUM_UNIT-1:0] lane_wanted;
  logic [  NUM_UNIT-1:0] lane_quiet;
  logic [  NUM_UNIT-1:0] lane_pool;
  logic                  lane_valid;
  logic [    UNIT_W-1:0] lane_offset;
  logic [    UNIT_W-1:0] lane_unit;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2*NUM_UNIT-1:0] rotated_bits;  // upper half is the wrap
  logic [  NUM_UNIT-1:0] rotated_onehot;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [  NUM_UNIT-1:0] seq_hold;

  always_comb begin
    for (int unsigned unit = 0; unit < NUM_UNIT; unit++) begin
      seq_hold[unit] = seq_state_q[unit] == SEQ_HOLD;
    end
  end

  assign lane_wanted = seq_hold & ~seq_done & ~(seq_rfm_q & rfm_late);

  assign lane_quiet = lane_wanted & ~unit_urgent_read_q;
  assign lane_pool = (lane_quiet != '0) ? lane_quiet : lane_wanted;
  assign rotated_bits = {lane_pool, lane_pool} >> (req_unit_q + 1'b1);
  assign lane_unit = lane_offset + req_unit_q + 1'b1;

  qdc_find_first #(
      .WIDTH(NUM_UNIT)
  ) u_choose (
      .bits_i  (rotated_bits[NUM_UNIT-1:0]),
      .valid_o (lane_valid),
      .idx_o   (lane_offset),
      .onehot_o(rotated_onehot)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_unit_q  <= '0;
      sent_unit_q <= '0;
    end else begin
      if (lane_valid) req_unit_q <= lane_unit;
      sent_unit_q <= req_unit_q;
    end
  end

  // MAINTENANCE REQUEST
  // The request is formed afresh every cycle. The timing checker refuses any request in the cycle
  // after an issue, because only then does this unit see the issue and drop it.
  logic lane_all_bank;
  logic lane_rfm;

  assign lane_rfm = seq_rfm_q[lane_unit];
  assign lane_all_bank = unit_all_bank(lane_rfm, same_bank_q, rfm_all_bank_q);

  always_comb begin
    maint_d = maint_q;
    if (!enable) begin
      maint_d = '0;
    end else if (init_state_q == INIT_PRECHARGE) begin
      maint_d = '{valid: 1'b1, cmd: CMD_PREAB, rank: init_rank_q, bg: '0, ba: '0};
      if (maint_issued) maint_d.valid = 1'b0;
    end else if (counting && lane_valid) begin
      maint_d.valid = 1'b1;
      maint_d.rank  = lane_unit[UNIT_W-1-:RANK_W];
      maint_d.bg    = '0;
      maint_d.ba    = lane_all_bank ? '0 : lane_unit[BA_W-1:0];
      if (seq_open[lane_unit]) begin
        maint_d.cmd = lane_all_bank ? CMD_PREAB : CMD_PRESB;
      end else if (lane_rfm) begin
        maint_d.cmd = lane_all_bank ? CMD_RFMAB : CMD_RFMSB;
      end else begin
        maint_d.cmd = lane_all_bank ? CMD_REFAB : CMD_REFSB;
      end
    end else begin
      maint_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_q <= '0;
      sent_q  <= '0;
    end else begin
      maint_q <= maint_d;
      sent_q  <= maint_q;
    end
  end

  assign ref_tc_maint_o        = maint_q;
  assign ref_sched_init_done_o = init_done_q;
  assign ref_sched_block_o     = block_q;

endmodule
