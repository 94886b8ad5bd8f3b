// Timer widths and slot helpers shared by the timing checker and its timers.
package qdc_tc_pkg;

  import qdc_pkg::*;

  // WIDTHS
  localparam int unsigned TIMER_W = 10;  // bank, bank-group, rank and data-bus timers
  localparam int unsigned BUSY_W = TRFC_W;  // refresh busy timers
  localparam int unsigned OFFSET_W = 14;  // signed slot offsets
  localparam int unsigned CODE_W = 4;
  localparam logic [CODE_W-1:0] CODE_BLOCKED = 4'd8;  // no slot in the next cycle

  typedef logic signed [OFFSET_W-1:0] offset_t;
  typedef offset_t [SLOTS-1:0] slot_table_t;
  typedef logic [SLOTS-1:0] slot_mask_t;

  // CONSTRAINTS LESS ONE CYCLE
  // Each field holds t - 8 for a constraint t, so a command at slot s moves the
  // timer of the constraint to s + field.
  typedef struct packed {
    offset_t rcd;
    offset_t rp;
    offset_t ras;
    offset_t rc;
    offset_t rtp;
    offset_t wr_to_pre;  // CWL + 8 + tWR
    offset_t rrd_s;
    offset_t rrd_l;
    offset_t faw;
    offset_t ccd_s;
    offset_t ccd_l;
    offset_t wr_to_rd_s;  // CWL + 8 + tWTR_S
    offset_t wr_to_rd_l;  // CWL + 8 + tWTR_L
    offset_t rtw;
    offset_t ppd;
    offset_t rfc;
    offset_t rfcsb;
    offset_t ras_rp;  // tRAS + tRP, ACT to the ACT after its earliest PRE
    offset_t rtp_rp;  // tRTP + tRP
    offset_t wr_rp;  // CWL + 8 + tWR + tRP
    offset_t rd_to_wr_bus;  // CL - CWL, read burst end to the next WR
    offset_t wr_to_rd_bus;  // CWL - CL, write burst end to the next RD
    offset_t rd_to_wr_bus_rank;  // the same with tRTRS added for a rank change
    offset_t wr_to_rd_bus_rank;
    offset_t rtrs;  // tRTRS itself, same direction after a rank change
  } tc_delay_t;

  // SLOT HELPERS
  function automatic offset_t offset_of(logic [TCK_W-1:0] value);
    return offset_t'({1'b0, value});
  endfunction

  function automatic offset_t long_offset_of(logic [TRFC_W-1:0] value);
    return offset_t'({1'b0, value});
  endfunction

  function automatic logic [CODE_W-1:0] code_of(offset_t value);
    if (value <= 0) begin
      return '0;
    end else if (value >= offset_t'(SLOTS)) begin
      return CODE_BLOCKED;
    end
    return {1'b0, value[SLOT_W-1:0]};
  endfunction

  function automatic slot_mask_t allowed_slots(logic [CODE_W-1:0] code);
    slot_mask_t mask;
    for (int slot = 0; slot < SLOTS; slot++) begin
      mask[slot] = !code[SLOT_W] && (code[SLOT_W-1:0] <= SLOT_W'(slot));
    end
    return mask;
  endfunction

  // The reductions below are written per bit over whole vectors so that
  // they map to balanced trees.
  function automatic slot_mask_t first_slot(slot_mask_t candidates);
    slot_mask_t onehot;
    for (int slot = 0; slot < SLOTS; slot++) begin
      onehot[slot] = candidates[slot] && !(|(candidates & slot_mask_t'((1 << slot) - 1)));
    end
    return onehot;
  endfunction

  function automatic logic [SLOT_W-1:0] slot_index(slot_mask_t onehot);
    logic [SLOT_W-1:0] index;
    for (int bit_index = 0; bit_index < SLOT_W; bit_index++) begin
      slot_mask_t with_bit;
      for (int slot = 0; slot < SLOTS; slot++) begin
        with_bit[slot] = slot[bit_index];
      end
      index[bit_index] = |(onehot & with_bit);
    end
    return index;
  endfunction

  // Free slots for a command of one or two clocks. A two-clock command at
  // slot 7 spills into slot 0 of the next cycle, which is always free then.
  function automatic slot_mask_t fitting_slots(slot_mask_t busy, logic two_clocks);
    slot_mask_t fit;
    for (int slot = 0; slot < SLOTS; slot++) begin
      fit[slot] = !busy[slot] && (!two_clocks || slot == SLOTS - 1 || !busy[(slot+1)%SLOTS]);
    end
    return fit;
  endfunction

  function automatic slot_mask_t occupied_slots(slot_mask_t onehot, logic two_clocks);
    return onehot | (two_clocks ? {onehot[SLOTS-2:0], 1'b0} : '0);
  endfunction

  function automatic slot_table_t slot_table(offset_t delay);
    slot_table_t table_out;
    for (int slot = 0; slot < SLOTS; slot++) begin
      table_out[slot] = delay + offset_t'(slot);
    end
    return table_out;
  endfunction

  function automatic offset_t select_slot(slot_table_t table_in, slot_mask_t onehot);
    offset_t value;
    for (int bit_index = 0; bit_index < OFFSET_W; bit_index++) begin
      slot_mask_t terms;
      for (int slot = 0; slot < SLOTS; slot++) begin
        terms[slot] = onehot[slot] && table_in[slot][bit_index];
      end
      value[bit_index] = |terms;
    end
    return value;
  endfunction

  function automatic logic [TIMER_W-1:0] timer_of(offset_t value);
    return (value <= 0) ? '0 : TIMER_W'(value);
  endfunction

  // TIMER LOADS
  // Values and codes are formed per slot ahead of the slot choice, so the
  // choice only drives the final selects.
  typedef struct packed {
    logic [TIMER_W-1:0] value;
    logic [CODE_W-1:0]  code;
  } timer_load_t;

  function automatic timer_load_t load_at(slot_table_t table_in, slot_mask_t onehot);
    timer_load_t load;
    timer_load_t options[SLOTS];
    for (int slot = 0; slot < SLOTS; slot++) begin
      options[slot] = '{value: timer_of(table_in[slot]), code: code_of(table_in[slot])};
    end
    for (int bit_index = 0; bit_index < $bits(timer_load_t); bit_index++) begin
      slot_mask_t terms;
      for (int slot = 0; slot < SLOTS; slot++) begin
        terms[slot] = onehot[slot] && options[slot][bit_index];
      end
      load[bit_index] = |terms;
    end
    return load;
  endfunction

  function automatic timer_load_t later_load_at(logic [TIMER_W-1:0] own_value,
                                                logic [CODE_W-1:0] own_code, slot_table_t table_in,
                                                slot_mask_t onehot);
    timer_load_t load;
    slot_mask_t  keep_own;
    load = load_at(table_in, onehot);
    for (int slot = 0; slot < SLOTS; slot++) begin
      keep_own[slot] = onehot[slot] && offset_t'({1'b0, own_value}) >= table_in[slot];
    end
    if (|keep_own) begin
      load.value = own_value;
      load.code  = own_code;
    end
    return load;
  endfunction

  function automatic logic [BUSY_W-1:0] busy_of(offset_t value);
    return (value <= 0) ? '0 : BUSY_W'(value);
  endfunction

endpackage
