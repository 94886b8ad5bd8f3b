// Per-entry row-hit bits of a queue, kept from the issued row and precharge events.
module qdc_row_hit
  import qdc_pkg::*;
#(
    parameter int unsigned DEPTH = 64
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  qdc_issue_t                  tc_issue_i        [NUM_LANE],
    input  qdc_bank_state_t             tc_bank_state_i   [NUM_BANK],
    input  logic            [DEPTH-1:0] load_i,                        // entry written this cycle
    input  qdc_dram_addr_t              load_addr_i,
    input  logic            [DEPTH-1:0] load_second_i,                 // second write port
    input  qdc_dram_addr_t              load_second_addr_i,
    input  qdc_dram_addr_t              entry_addr_i      [   DEPTH],
    output logic            [DEPTH-1:0] hit_o
);

  typedef struct packed {
    logic opened;  // ACT to the bank this cycle
    logic opened_hit;  // and to the entry's row
    logic closed;  // precharge of the bank this cycle
  } bank_event_t;

  // A bank takes at most one ACT or precharge in a cycle (tRP and tRAS both exceed a cycle), so
  // the lanes are ORed instead of applied in order.
  function automatic bank_event_t bank_event(qdc_issue_t issue[NUM_LANE], logic [BANK_W-1:0] bank,
                                             logic [ROW_W-1:0] row);
    bank_event_t event_sum;
    event_sum = '0;
    for (int lane = 0; lane < NUM_LANE; lane++) begin
      logic rank_match;
      logic bank_match;
      rank_match = issue[lane].valid && (issue[lane].rank == bank[BANK_W-1-:RANK_W]);
      bank_match = rank_match && ({issue[lane].bg, issue[lane].ba} == bank[BG_W+BA_W-1:0]);
      unique case (issue[lane].cmd)
        CMD_ACT: begin
          event_sum.opened |= bank_match;
          event_sum.opened_hit |= bank_match && (issue[lane].row == row);
        end
        CMD_PRE: event_sum.closed |= bank_match;
        CMD_RD, CMD_WR: event_sum.closed |= bank_match && issue[lane].ap;
        CMD_PREAB, CMD_REFAB, CMD_RFMAB: event_sum.closed |= rank_match;
        CMD_PRESB, CMD_REFSB, CMD_RFMSB: begin
          event_sum.closed |= rank_match && (issue[lane].ba == bank[BA_W-1:0]);
        end
        default: ;
      endcase
    end
    return event_sum;
  endfunction

  function automatic logic next_hit(logic hit, bank_event_t event_sum);
    if (event_sum.opened) begin
      return event_sum.opened_hit;
    end
    return hit && !event_sum.closed;
  endfunction

  logic [ DEPTH-1:0] hit_q;
  logic [ DEPTH-1:0] hit_d;
  logic [BANK_W-1:0] load_bank;
  logic [BANK_W-1:0] load_second_bank;
  logic              load_hit;
  logic              load_second_hit;

  // INSTALL-TIME STATE
  // The events of this cycle are applied to a new entry as well, so the result is right
  // whether or not the bank state already shows them.
  always_comb begin
    load_bank = bank_of(load_addr_i);
    load_second_bank = bank_of(load_second_addr_i);
    load_hit = next_hit(
      tc_bank_state_i[load_bank].open && (tc_bank_state_i[load_bank].row == load_addr_i.row),
      bank_event(
        tc_issue_i, load_bank, load_addr_i.row)
    );
    load_second_hit = next_hit(
      tc_bank_state_i[load_second_bank].open
        && (tc_bank_state_i[load_second_bank].row == load_second_addr_i.row),
      bank_event(
        tc_issue_i, load_second_bank, load_second_addr_i.row)
    );
  end

  // EVENTS
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      if (load_i[e]) begin
        hit_d[e] = load_hit;
      end else if (load_second_i[e]) begin
        hit_d[e] = load_second_hit;
      end else begin
        hit_d[e] = next_hit(hit_q[e],
                            bank_event(tc_issue_i, bank_of(entry_addr_i[e]), entry_addr_i[e].row));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q <= '0;
    end else begin
      hit_q <= hit_d;
    end
  end

  assign hit_o = hit_q;

endmodule
