// All-bank refresh per rank and the precharge sequence after enable.
module qdc_refresh
  import qdc_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Only enable, tRC, tREFI and the rank count are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  qdc_cfg_t                      cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  qdc_issue_t                    tc_issue_i           [NUM_LANE],
    output qdc_maint_req_t                ref_tc_maint_o,
    output logic           [NUM_RANK-1:0] ref_sched_block_o,
    output logic                          ref_sched_init_done_o
);

  // Column and ACT picks made before the block rose can still issue for two cycles, so the PREab
  // request waits this many cycles after the block to find the rank quiet.
  localparam int unsigned BLOCK_SETTLE = 3;
  localparam int unsigned SETTLE_W = $clog2(BLOCK_SETTLE + 1);
  localparam int unsigned OWED_W = 4;
  localparam logic [OWED_W-1:0] OWED_MAX = '1;
  localparam int unsigned WAIT_W = TCK_W - SLOT_W + 1;
  localparam int unsigned TICK_LOW_W = SLOT_W + 1;

  // MAINTENANCE LANE FEEDBACK
  qdc_maint_req_t maint_q;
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
  assign init_pre_issued = maint_issued && (maint_q.cmd == CMD_PREAB) &&
      (init_state_q == INIT_PRECHARGE);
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

  // PER-RANK REFRESH
  // Rank 1 starts half a tREFI after rank 0, so the two ranks do not close together.
  typedef enum logic [1:0] {
    RANK_IDLE,
    RANK_SETTLE,
    RANK_PRECHARGE,
    RANK_REFRESH
  } rank_state_e;

  rank_state_e [NUM_RANK-1:0]               rank_state_q;
  rank_state_e [NUM_RANK-1:0]               rank_state_d;
  logic        [NUM_RANK-1:0][SETTLE_W-1:0] settle_q;
  logic        [NUM_RANK-1:0][SETTLE_W-1:0] settle_d;
  logic        [NUM_RANK-1:0][  OWED_W-1:0] owed_q;
  logic        [NUM_RANK-1:0][  OWED_W-1:0] owed_d;
  logic        [NUM_RANK-1:0][ TREFI_W-1:0] refi_left_q;  // DRAM clocks to the next tick
  logic        [NUM_RANK-1:0][ TREFI_W-1:0] refi_left_d;
  logic        [NUM_RANK-1:0]               block_q;
  logic        [NUM_RANK-1:0]               rank_active;
  logic        [NUM_RANK-1:0]               refi_tick;
  logic        [NUM_RANK-1:0]               pre_issued;
  logic        [NUM_RANK-1:0]               ref_issued;
  logic        [NUM_RANK-1:0]               wants_lane;

  always_comb begin
    for (int unsigned rank = 0; rank < NUM_RANK; rank++) begin
      rank_active[rank] = (rank == 0) || cfg_i.map.two_ranks;
      pre_issued[rank]  = maint_issued && (maint_q.cmd == CMD_PREAB) &&
          (maint_q.rank == RANK_W'(rank)) && (rank_state_q[rank] == RANK_PRECHARGE);
      ref_issued[rank]  = maint_issued && (maint_q.cmd == CMD_REFAB) &&
          (maint_q.rank == RANK_W'(rank)) && (rank_state_q[rank] == RANK_REFRESH);

      // tREFI interval in DRAM clocks
      // The tick cycle reloads tREFI less the clocks already spent, so no fraction is lost.
      refi_tick[rank] = (refi_left_q[rank][TREFI_W-1:TICK_LOW_W] == '0) &&
          (refi_left_q[rank][TICK_LOW_W-1:0] <= TICK_LOW_W'(SLOTS));
      refi_left_d[rank] = refi_tick[rank] ? cfg_i.tim.t_refi -
          TREFI_W'(TICK_LOW_W'(SLOTS) - refi_left_q[rank][TICK_LOW_W-1:0]) :
          {refi_left_q[rank][TREFI_W-1:SLOT_W] - 1'b1, refi_left_q[rank][SLOT_W-1:0]};

      // owed count
      owed_d[rank] = owed_q[rank];
      if (refi_tick[rank] && !ref_issued[rank] && (owed_q[rank] != OWED_MAX)) begin
        owed_d[rank] = owed_q[rank] + 1'b1;
      end else if (!refi_tick[rank] && ref_issued[rank]) begin
        owed_d[rank] = owed_q[rank] - 1'b1;
      end

      // sequence
      rank_state_d[rank] = rank_state_q[rank];
      settle_d[rank]     = settle_q[rank];
      unique case (rank_state_q[rank])
        RANK_IDLE: begin
          settle_d[rank] = SETTLE_W'(BLOCK_SETTLE);
          if (owed_q[rank] != '0) rank_state_d[rank] = RANK_SETTLE;
        end
        RANK_SETTLE: begin
          settle_d[rank] = settle_q[rank] - 1'b1;
          if (settle_q[rank] == '0) rank_state_d[rank] = RANK_PRECHARGE;
        end
        RANK_PRECHARGE: begin
          if (pre_issued[rank]) rank_state_d[rank] = RANK_REFRESH;
        end
        RANK_REFRESH: begin
          if (ref_issued[rank]) rank_state_d[rank] = RANK_IDLE;
        end
        default: rank_state_d[rank] = RANK_IDLE;
      endcase

      // Hold everything at its starting point until init is done.
      if (!init_done_q || !rank_active[rank]) begin
        rank_state_d[rank] = RANK_IDLE;
        owed_d[rank]       = rank_active[rank] ? OWED_W'(1) : '0;
        refi_left_d[rank]  = (rank == 0) ? cfg_i.tim.t_refi : (cfg_i.tim.t_refi >> 1);
      end

      wants_lane[rank] = (rank_state_q[rank] == RANK_PRECHARGE) ||
          (rank_state_q[rank] == RANK_REFRESH);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_state_q <= {NUM_RANK{RANK_IDLE}};
      settle_q     <= '0;
      owed_q       <= '0;
      refi_left_q  <= '0;
      block_q      <= '0;
    end else begin
      rank_state_q <= rank_state_d;
      settle_q     <= settle_d;
      owed_q       <= owed_d;
      refi_left_q  <= refi_left_d;
      for (int unsigned rank = 0; rank < NUM_RANK; rank++) begin
        block_q[rank] <= (rank_state_d[rank] != RANK_IDLE);
      end
    end
  end

  // MAINTENANCE REQUEST
  // One request is held until tc_issue shows it. A new one loads only into an empty register, so
  // the source that was just served has already moved on. Ranks alternate when both wait.
  logic [RANK_W-1:0] last_rank_q;
  logic [RANK_W-1:0] grant_rank;
  qdc_maint_req_t    maint_next;

  always_comb begin
    grant_rank       = wants_lane[last_rank_q+1'b1] ? last_rank_q + 1'b1 : last_rank_q;

    maint_next       = '0;
    maint_next.valid = 1'b1;
    if (init_state_q == INIT_PRECHARGE) begin
      maint_next.cmd  = CMD_PREAB;
      maint_next.rank = init_rank_q;
    end else if (wants_lane[grant_rank]) begin
      maint_next.cmd  = (rank_state_q[grant_rank] == RANK_PRECHARGE) ? CMD_PREAB : CMD_REFAB;
      maint_next.rank = grant_rank;
    end else begin
      maint_next.valid = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_q     <= '0;
      last_rank_q <= '0;
    end else begin
      if (!enable || maint_issued) begin
        maint_q <= '0;
      end else if (!maint_q.valid) begin
        maint_q <= maint_next;
        if (maint_next.valid) last_rank_q <= maint_next.rank;
      end
    end
  end

  assign ref_tc_maint_o        = maint_q;
  assign ref_sched_init_done_o = init_done_q;

  assign ref_sched_block_o     = block_q;

endmodule
