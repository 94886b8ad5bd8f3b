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
    input  qdc_sched_entry_t                rq_sched_entry_i     [RQ_DEPTH],
    input  qdc_sched_entry_t                wq_sched_entry_i     [WQ_DEPTH],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [NUM_PART-1:0] part_urgent_i,
    input  logic             [NUM_BANK-1:0] rh_ref_rfm_pending_i,
    output qdc_maint_req_t                  ref_tc_maint_o,
    output logic             [NUM_BANK-1:0] ref_sched_block_o,
    output logic                            ref_sched_init_done_o
);

  // Refresh units are indexed {rank, ba}. In all-bank mode only the units with ba 0 are used,
  // each standing for its whole rank.
  localparam int unsigned NUM_UNIT = NUM_RANK * NUM_BA;
  localparam int unsigned UNIT_W = RANK_W + BA_W;
  localparam int unsigned OWED_W = 5;
  localparam int unsigned COOL_W = TRFC_W - SLOT_W + 1;
  localparam int unsigned WAIT_W = TCK_W - SLOT_W + 1;

  // Column and ACT picks made before the block rose can still reach S2 for two cycles, so the
  // precharge request waits this many cycles after the job starts. The timing checker refuses the
  // request in a cycle that holds a conflicting pick, which covers the last of them.
  localparam int unsigned BLOCK_SETTLE = 3;
  localparam int unsigned SETTLE_W = $clog2(BLOCK_SETTLE + 1);

  // The tracker clears a pending bit in the cycle after it sees the RFM, and this unit registers
  // the bits twice more, so pending bits are ignored for this many cycles after an RFM issues.
  // One cycle is margin for a tracker that takes a cycle longer.
  localparam int unsigned RFM_HOLDOFF = 4;
  localparam int unsigned HOLDOFF_W = $clog2(RFM_HOLDOFF + 1);

  // A bank-set command waits for a cycle in which its rank took no other command. After this many
  // such cycles in a row the job blocks the whole rank.
  localparam int unsigned ESCALATE_AFTER = 8;
  localparam int unsigned ESCALATE_W = $clog2(ESCALATE_AFTER + 1);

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
  qdc_maint_req_t maint_q;
  qdc_maint_req_t maint_d;
  logic           maint_issued;
  logic           enable;

  assign enable = cfg_i.enable;
  assign maint_issued = maint_q.valid && tc_issue_i[LANE_MAINT].valid &&
      (tc_issue_i[LANE_MAINT].cmd == maint_q.cmd) && (tc_issue_i[LANE_MAINT].rank == maint_q.rank);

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

  // JOB STATE
  typedef enum logic [1:0] {
    JOB_IDLE,
    JOB_SETTLE,
    JOB_PRECHARGE,
    JOB_COMMAND
  } job_state_e;

  typedef struct packed {
    logic              rfm;       // 0 refresh, 1 RFM
    logic              all_bank;
    logic [RANK_W-1:0] rank;
    logic [BA_W-1:0]   ba;
  } job_t;

  job_state_e                job_state_q;
  job_state_e                job_state_d;
  job_t                      job_q;
  job_t                      job_next;
  logic                      job_start;
  logic                      job_done;
  logic       [SETTLE_W-1:0] settle_q;

  assign job_done = (job_state_q == JOB_COMMAND) && maint_issued;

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

  always_comb begin
    for (int unsigned unit = 0; unit < NUM_UNIT; unit++) begin
      logic [RANK_W-1:0] rank;
      logic [  BA_W-1:0] ba;
      {rank, ba} = UNIT_W'(unit);
      unit_refreshed[unit] = job_done && !job_q.rfm && (job_q.rank == rank) && (job_q.ba == ba);
      unit_cool_load[unit] = job_done && (job_q.rank == rank) &&
          (job_q.all_bank || !same_bank_q || (job_q.ba == ba));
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
        .cool_cycles_i (job_q.all_bank ? cool_all_bank : cool_same_bank),
        .owed_o        (unit_owed[unit]),
        .urgent_o      (unit_urgent[unit]),
        .at_budget_o   (unit_at_budget[unit]),
        .pull_ok_o     (unit_pull_ok[unit]),
        .cooling_o     (unit_cooling[unit])
    );
  end

  // JOB CHOICE
  // Urgent refreshes go first, those of units without a read of an urgent partition ahead of the
  // rest. RFMs come next, then refreshes at the budget, then refreshes of idle units that are owed
  // or may be pulled in. Within a class the units take turns after the one last started.
  logic [ HOLDOFF_W-1:0] holdoff_q;
  logic [  NUM_UNIT-1:0] want_urgent_quiet;
  logic [  NUM_UNIT-1:0] want_urgent;
  logic [  NUM_UNIT-1:0] want_rfm;
  logic [  NUM_UNIT-1:0] want_budget;
  logic [  NUM_UNIT-1:0] want_idle;
  logic [  NUM_UNIT-1:0] want_chosen;
  logic [    UNIT_W-1:0] last_unit_q;
  logic                  chosen_valid;
  logic [    UNIT_W-1:0] chosen_unit;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2*NUM_UNIT-1:0] rotated_bits;  // upper half is the wrap
  logic [  NUM_UNIT-1:0] rotated_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  rfm_chosen;

  assign want_urgent = unit_urgent;
  assign want_urgent_quiet = unit_urgent & ~unit_urgent_read_q;
  assign want_rfm = (holdoff_q == '0) ? unit_rfm_q : '0;
  assign want_budget = unit_at_budget;
  assign want_idle = unit_pull_ok & ~unit_queued_q & ~unit_cooling;

  always_comb begin
    rfm_chosen = 1'b0;
    if (want_urgent_quiet != '0) begin
      want_chosen = want_urgent_quiet;
    end else if (want_urgent != '0) begin
      want_chosen = want_urgent;
    end else if (want_rfm != '0) begin
      want_chosen = want_rfm;
      rfm_chosen  = 1'b1;
    end else if (want_budget != '0) begin
      want_chosen = want_budget;
    end else begin
      want_chosen = want_idle;
    end
  end

  // Rotate so that the unit after the last one started comes first.
  assign rotated_bits = {want_chosen, want_chosen} >> (last_unit_q + 1'b1);

  qdc_find_first #(
      .WIDTH(NUM_UNIT)
  ) u_choose (
      .bits_i  (rotated_bits[NUM_UNIT-1:0]),
      .valid_o (chosen_valid),
      .idx_o   (chosen_unit),
      .onehot_o(rotated_onehot)
  );

  always_comb begin
    logic [UNIT_W-1:0] unit;
    unit                         = chosen_unit + last_unit_q + 1'b1;
    job_next.rfm                 = rfm_chosen;
    job_next.all_bank            = rfm_chosen ? rfm_all_bank_q : !same_bank_q;
    {job_next.rank, job_next.ba} = unit;
  end

  assign job_start = (job_state_q == JOB_IDLE) && counting && chosen_valid;

  // JOB SEQUENCE
  always_comb begin
    job_state_d = job_state_q;
    unique case (job_state_q)
      JOB_IDLE:      if (job_start) job_state_d = JOB_SETTLE;
      JOB_SETTLE:    if (settle_q == '0) job_state_d = JOB_PRECHARGE;
      JOB_PRECHARGE: if (maint_issued) job_state_d = JOB_COMMAND;
      JOB_COMMAND:   if (maint_issued) job_state_d = JOB_IDLE;
      default:       job_state_d = JOB_IDLE;
    endcase
    if (!counting) job_state_d = JOB_IDLE;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_state_q <= JOB_IDLE;
      job_q       <= '0;
      last_unit_q <= '0;
      settle_q    <= '0;
      holdoff_q   <= '0;
    end else begin
      job_state_q <= job_state_d;
      if (job_start) begin
        job_q       <= job_next;
        last_unit_q <= {job_next.rank, job_next.ba};
        settle_q    <= SETTLE_W'(BLOCK_SETTLE);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
      if (job_done && job_q.rfm) begin
        holdoff_q <= HOLDOFF_W'(RFM_HOLDOFF);
      end else if (holdoff_q != '0) begin
        holdoff_q <= holdoff_q - 1'b1;
      end
    end
  end

  // ESCALATION
  // Counts cycles in a row in which a waiting bank-set command saw another command to its rank on
  // tc_issue, which is what keeps the timing checker from issuing it.
  logic                  job_waiting;
  logic                  rank_touched;
  logic [ESCALATE_W-1:0] touched_run_q;
  logic                  escalate_q;

  assign job_waiting = ((job_state_q == JOB_PRECHARGE) || (job_state_q == JOB_COMMAND)) &&
      !maint_issued;

  always_comb begin
    rank_touched = 1'b0;
    for (int unsigned lane = LANE_COL; lane <= LANE_ROW1; lane++) begin
      rank_touched |= tc_issue_i[lane].valid && (tc_issue_i[lane].rank == job_q.rank);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      touched_run_q <= '0;
      escalate_q    <= 1'b0;
    end else begin
      if (!job_waiting || !rank_touched) begin
        touched_run_q <= '0;
      end else if (touched_run_q != ESCALATE_W'(ESCALATE_AFTER)) begin
        touched_run_q <= touched_run_q + 1'b1;
      end
      if (job_state_d == JOB_IDLE) begin
        escalate_q <= 1'b0;
      end else if (!job_q.all_bank && (touched_run_q == ESCALATE_W'(ESCALATE_AFTER))) begin
        escalate_q <= 1'b1;
      end
    end
  end

  // BLOCK
  // The job's banks are blocked from the cycle after it starts until its command shows on
  // tc_issue. Urgent units are blocked from the cycle after their count passes POSTPONE_MAX.
  logic [NUM_BANK-1:0] block_q;
  logic [NUM_BANK-1:0] block_d;
  logic                job_running;

  assign job_running = (job_state_q != JOB_IDLE) && !job_done;

  always_comb begin
    block_d = '0;
    if (job_running) begin
      block_d |= cover_banks(job_q.all_bank || escalate_q, job_q.rank, job_q.ba);
    end
    for (int unsigned unit = 0; unit < NUM_UNIT; unit++) begin
      logic [RANK_W-1:0] rank;
      logic [  BA_W-1:0] ba;
      {rank, ba} = UNIT_W'(unit);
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

  // MAINTENANCE REQUEST
  // One request is held until tc_issue shows it. The command after a precharge loads in the cycle
  // the precharge shows, so the timing checker never sees the issued request twice.
  always_comb begin
    maint_d = maint_q;
    if (!enable) begin
      maint_d = '0;
    end else if (init_state_q == INIT_PRECHARGE) begin
      maint_d = '{valid: 1'b1, cmd: CMD_PREAB, rank: init_rank_q, bg: '0, ba: '0};
      if (maint_issued) maint_d.valid = 1'b0;
    end else if ((job_state_q == JOB_SETTLE) && (settle_q == '0)) begin
      maint_d = '{
          valid: 1'b1,
          cmd: job_q.all_bank ? CMD_PREAB : CMD_PRESB,
          rank: job_q.rank,
          bg: '0,
          ba: job_q.all_bank ? '0 : job_q.ba
      };
    end else if ((job_state_q == JOB_PRECHARGE) && maint_issued) begin
      maint_d.cmd = job_q.rfm ? (job_q.all_bank ? CMD_RFMAB : CMD_RFMSB) :
          (job_q.all_bank ? CMD_REFAB : CMD_REFSB);
    end else if (maint_issued) begin
      maint_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_q <= '0;
    end else begin
      maint_q <= maint_d;
    end
  end

  assign ref_tc_maint_o        = maint_q;
  assign ref_sched_init_done_o = init_done_q;
  assign ref_sched_block_o     = block_q;

endmodule
