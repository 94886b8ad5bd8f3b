// Space-saving ACT tables of one rank's banks, with their cleared and RFM-pending flags.
module qdc_rh_table
  import qdc_pkg::*;
#(
    parameter int unsigned NUM_ENTRY = 16,
    parameter int unsigned COUNT_W   = 14
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      enable_i,
    input  logic [       COUNT_W-1:0] limit_i,       // RH_THRESHOLD - 1
    input  logic                      act_valid_i,
    input  logic [     BG_W+BA_W-1:0] act_bank_i,
    input  logic [         ROW_W-1:0] act_row_i,
    input  logic [BANKS_PER_RANK-1:0] rfm_bank_i,    // banks mitigated this cycle
    output logic [BANKS_PER_RANK-1:0] rfm_pending_o
);

  localparam int unsigned BANK_IDX_W = BG_W + BA_W;
  localparam int unsigned ENTRY_W = ROW_W + COUNT_W;
  localparam int unsigned WORD_W = NUM_ENTRY * ENTRY_W;

  typedef struct packed {
    logic [ROW_W-1:0]   row;
    logic [COUNT_W-1:0] count;
  } entry_t;

  typedef entry_t [NUM_ENTRY-1:0] word_t;

  // TABLE RAM
  logic                   ram_wr_en;
  logic  [BANK_IDX_W-1:0] ram_wr_addr;
  word_t                  ram_wr_data;
  word_t                  ram_wr_mask;
  word_t                  ram_rd_data;

  qdc_ram_1r1w #(
      .DEPTH(BANKS_PER_RANK),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (ram_wr_en),
      .wr_addr_i(ram_wr_addr),
      .wr_data_i(ram_wr_data),
      .wr_mask_i(ram_wr_mask),
      .rd_en_i  (act_valid_i),
      .rd_addr_i(act_bank_i),
      .rd_data_o(ram_rd_data)
  );

  // FLAGS
  // A bank's word is stale while its cleared flag is set. The first update after the flag rose
  // writes the whole word, so the RAM needs no initialisation after reset.
  logic [BANKS_PER_RANK-1:0] cleared_q;
  logic [BANKS_PER_RANK-1:0] pending_q;

  // S0 READ
  logic                      valid_s1_q;
  logic [    BANK_IDX_W-1:0] bank_s1_q;
  logic [         ROW_W-1:0] row_s1_q;
  logic                      cleared_s1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= enable_i && act_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (act_valid_i) begin
      bank_s1_q    <= act_bank_i;
      row_s1_q     <= act_row_i;
      cleared_s1_q <= cleared_q[act_bank_i];
    end
  end

  // S1 MATCH AND VICTIM
  // The victim comes from all pairwise count comparisons at once, because a tree of minimum
  // stages would not fit behind the RAM access in one cycle.
  logic [NUM_ENTRY-1:0]                match_s1;
  logic [NUM_ENTRY-1:0][NUM_ENTRY-1:0] beats_s1;  // [i][j]: entry i goes before entry j as victim
  logic [NUM_ENTRY-1:0]                victim_s1;
  logic [NUM_ENTRY-1:0]                select_s1;
  logic                                hit_s1;
  logic                                kill_s1;

  always_comb begin
    for (int unsigned i = 0; i < NUM_ENTRY; i++) begin
      match_s1[i] = (ram_rd_data[i].row == row_s1_q) && (ram_rd_data[i].count != '0);
    end

    // smallest count, lowest number among equals
    for (int unsigned i = 0; i < NUM_ENTRY; i++) begin
      beats_s1[i][i] = 1'b1;
      for (int unsigned j = i + 1; j < NUM_ENTRY; j++) begin
        beats_s1[i][j] = ram_rd_data[i].count <= ram_rd_data[j].count;
        beats_s1[j][i] = !beats_s1[i][j];
      end
    end
    for (int unsigned i = 0; i < NUM_ENTRY; i++) begin
      victim_s1[i] = &beats_s1[i];
    end

    hit_s1 = |match_s1;
    if (cleared_s1_q) begin
      select_s1 = NUM_ENTRY'(1);
    end else if (hit_s1) begin
      select_s1 = match_s1;
    end else begin
      select_s1 = victim_s1;
    end

    kill_s1 = rfm_bank_i[bank_s1_q] || !enable_i;
  end

  logic                               valid_s2_q;
  logic [BANK_IDX_W-1:0]              bank_s2_q;
  logic [     ROW_W-1:0]              row_s2_q;
  logic                               cleared_s2_q;
  logic [ NUM_ENTRY-1:0]              select_s2_q;
  logic [ NUM_ENTRY-1:0][COUNT_W-1:0] count_s2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s2_q <= 1'b0;
    end else begin
      valid_s2_q <= valid_s1_q && !kill_s1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s1_q) begin
      bank_s2_q    <= bank_s1_q;
      row_s2_q     <= row_s1_q;
      cleared_s2_q <= cleared_s1_q;
      select_s2_q  <= select_s1;
      for (int unsigned i = 0; i < NUM_ENTRY; i++) begin
        count_s2_q[i] <= cleared_s1_q ? '0 : ram_rd_data[i].count;
      end
    end
  end

  // S2 UPDATE AND WRITE
  logic   [COUNT_W-1:0] count_s2;
  logic   [COUNT_W-1:0] count_next_s2;
  logic                 reach_s2;
  logic                 write_s2;
  entry_t               entry_s2;

  always_comb begin
    count_s2 = '0;
    for (int unsigned i = 0; i < NUM_ENTRY; i++) begin
      count_s2 |= select_s2_q[i] ? count_s2_q[i] : '0;
    end
    count_next_s2 = count_s2 + 1'b1;
    reach_s2 = count_s2 >= limit_i;

    // An RFM of the bank after the ACT wins, and the update is dropped.
    write_s2 = valid_s2_q && !rfm_bank_i[bank_s2_q] && enable_i;

    entry_s2.row = row_s2_q;
    entry_s2.count = count_next_s2;
    for (int unsigned i = 0; i < NUM_ENTRY; i++) begin
      ram_wr_data[i] = select_s2_q[i] ? entry_s2 : '0;
      ram_wr_mask[i] = (select_s2_q[i] || cleared_s2_q) ? '1 : '0;
    end
  end

  assign ram_wr_en   = write_s2;
  assign ram_wr_addr = bank_s2_q;

  // FLAG UPDATE
  logic [BANKS_PER_RANK-1:0] written_s2;
  logic [BANKS_PER_RANK-1:0] reached_s2;

  always_comb begin
    written_s2 = '0;
    written_s2[bank_s2_q] = write_s2;
    reached_s2 = written_s2 & {BANKS_PER_RANK{reach_s2}};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cleared_q <= '1;
      pending_q <= '0;
    end else if (!enable_i) begin
      cleared_q <= '1;
      pending_q <= '0;
    end else begin
      cleared_q <= (cleared_q & ~written_s2) | rfm_bank_i;
      pending_q <= (pending_q & ~rfm_bank_i) | reached_s2;
    end
  end

  assign rfm_pending_o = pending_q;

endmodule
