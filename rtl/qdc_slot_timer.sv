// Earliest-clock timer that loses one cycle of DRAM clocks every cycle.
module qdc_slot_timer
  import qdc_pkg::*;
  import qdc_tc_pkg::*;
#(
    parameter int unsigned WIDTH = TIMER_W
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              load_i,
    input  logic [ WIDTH-1:0] load_value_i,
    input  logic [CODE_W-1:0] load_code_i,
    output logic [ WIDTH-1:0] value_o,
    output logic [CODE_W-1:0] code_o,
    output logic [ WIDTH-1:0] decay_value_o,
    output logic [CODE_W-1:0] decay_code_o,
    output logic [CODE_W-1:0] next_code_o
);

  logic [WIDTH-1:0] value_q;
  logic [CODE_W-1:0] code_q;
  logic timer_en;
  logic [WIDTH-1:0] value_d;
  logic [CODE_W-1:0] code_d;
  logic past_two_cycles;

  // DECAY
  // The value is the earliest clock counted from slot 0 of the current cycle,
  // so the next cycle sees it eight clocks closer, never below zero.
  assign past_two_cycles = |value_q[WIDTH-1:SLOT_W+1];
  assign decay_value_o = value_q[WIDTH-1:SLOT_W] != '0 ? value_q - WIDTH'(SLOTS) : '0;
  assign decay_code_o = past_two_cycles ? CODE_BLOCKED :
                        value_q[SLOT_W] ? {1'b0, value_q[SLOT_W-1:0]} : '0;

  assign value_d = load_i ? load_value_i : decay_value_o;
  assign code_d = load_i ? load_code_i : decay_code_o;
  assign next_code_o = code_d;
  assign timer_en = load_i || value_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q <= '0;
      code_q  <= '0;
    end else if (timer_en) begin
      value_q <= value_d;
      code_q  <= code_d;
    end
  end

  assign value_o = value_q;
  assign code_o  = code_q;

endmodule
