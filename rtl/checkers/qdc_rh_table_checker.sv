// Assertions for one rank's row-hammer tables and their update pipeline.
// Checkers take whole structs and read only the fields their properties need.
/* verilator lint_off UNUSEDSIGNAL */
module qdc_rh_table_checker
  import qdc_pkg::*;
#(
    parameter int unsigned NUM_ENTRY = 16,
    parameter int unsigned COUNT_W   = 14
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      enable_i,
    input logic [       COUNT_W-1:0] limit_i,
    input logic                      act_valid_i,
    input logic [     BG_W+BA_W-1:0] act_bank_i,
    input logic [BANKS_PER_RANK-1:0] rfm_bank_i,
    input logic [BANKS_PER_RANK-1:0] rfm_pending_o,
    input logic                      ram_wr_en,
    input logic [     BG_W+BA_W-1:0] ram_wr_addr,
    input logic [BANKS_PER_RANK-1:0] cleared_q,
    input logic                      valid_s1_q,
    input logic                      cleared_s1_q,
    input logic [     NUM_ENTRY-1:0] match_s1,
    input logic                      valid_s2_q,
    input logic [     NUM_ENTRY-1:0] select_s2_q,
    input logic [       COUNT_W-1:0] count_s2,
    input logic                      reach_s2,
    input logic                      write_s2,
    input logic [BANKS_PER_RANK-1:0] written_s2
);

  localparam int unsigned BANK_IDX_W = BG_W + BA_W;

  // START OF CHECKS
  // Checks start after the first clock edge in reset, because every variable starts random.
  logic checks_on;

  initial checks_on = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_on <= 1'b1;
    end
  end

  // SHADOW OF THE LAST TWO ACTS
  // live_*: the ACT is still owed its update, no RFM of its bank and no disable since.
  logic                  live_d1_q;
  logic                  live_d2_q;
  logic [BANK_IDX_W-1:0] bank_d1_q;
  logic [BANK_IDX_W-1:0] bank_d2_q;
  logic                  act_d1_q;
  logic                  act_d2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_d1_q <= 1'b0;
      live_d2_q <= 1'b0;
      act_d1_q  <= 1'b0;
      act_d2_q  <= 1'b0;
      bank_d1_q <= '0;
      bank_d2_q <= '0;
    end else begin
      act_d1_q  <= act_valid_i;
      act_d2_q  <= act_d1_q;
      bank_d1_q <= act_bank_i;
      bank_d2_q <= bank_d1_q;
      live_d1_q <= act_valid_i && enable_i;
      live_d2_q <= live_d1_q && enable_i && !rfm_bank_i[bank_d1_q];
    end
  end

  logic update_owed;

  assign update_owed = live_d2_q && enable_i && !rfm_bank_i[bank_d2_q];

  // INPUT RULES
  a_rfm_not_on_act_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    act_valid_i |-> !rfm_bank_i[act_bank_i]);

  // The read of an ACT's word must not overtake the write of the previous ACT to the same bank.
  a_same_bank_act_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    act_valid_i |-> !(act_d1_q && (bank_d1_q == act_bank_i)) &&
        !(act_d2_q && (bank_d2_q == act_bank_i)));

  // EVERY ACT UPDATES ITS TABLE
  a_update_not_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    update_owed |-> ram_wr_en && (ram_wr_addr == bank_d2_q));

  a_update_was_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) ram_wr_en |-> update_owed);

  // LAZY CLEAR
  a_no_write_over_rfm :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ram_wr_en |-> !rfm_bank_i[ram_wr_addr]);

  a_rfm_leaves_bank_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (rfm_bank_i != '0) |=> ((cleared_q & $past(
      rfm_bank_i
  )) == $past(
      rfm_bank_i
  )));

  a_cleared_falls_by_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) ((~cleared_q & $past(
      cleared_q
  )) & ~$past(
      written_s2
  )) == '0);

  // TABLE CONTENTS
  // A row is held by at most one entry.
  a_row_held_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (valid_s1_q && !cleared_s1_q) |-> $onehot0(
      match_s1
  ));

  a_select_one_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) valid_s2_q |-> $onehot(
      select_s2_q
  ));

  // A pending bank takes no ACT, so a count stops at RH_THRESHOLD and never wraps.
  a_count_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    write_s2 |-> (count_s2 != '1));

  // PENDING FLAGS
  a_pending_rises_on_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) ((rfm_pending_o & ~$past(
      rfm_pending_o
  )) & ~$past(
      written_s2 &{BANKS_PER_RANK{reach_s2}}
  )) == '0);

  a_pending_falls_by_rfm :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) $past(
      enable_i
  ) |-> ((~rfm_pending_o & $past(
      rfm_pending_o
  )) & ~$past(
      rfm_bank_i
  )) == '0);

  a_rfm_clears_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (rfm_bank_i != '0) |=> ((rfm_pending_o & $past(
      rfm_bank_i
  )) == '0));

endmodule
/* verilator lint_on UNUSEDSIGNAL */
