// Per-partition occupancy, reserves and shared pool behind one side's ready bits.
module qdc_part_credit
  import qdc_pkg::*;
#(
    parameter int unsigned SIZE = RQ_HOST,
    parameter int unsigned RESERVE_W = 6,
    parameter int unsigned PARTS = NUM_PART
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic [PARTS-1:0][RESERVE_W-1:0] reserve_i,
    input logic [PARTS-1:0] capped_i,
    input logic [PARTS-1:0] act_limited_i,
    input logic alloc_valid_i,  // this cycle's accepted request
    input logic [PART_W-1:0] alloc_part_i,
    input logic [1:0] release_valid_i,
    input logic [1:0][PART_W-1:0] release_part_i,
    input logic room_next_i,  // physical resources free next cycle
    input logic port_open_next_i,  // the channel's AXI ready is high next cycle
    input logic port_any_next_i,  // every partition may present next cycle
    output logic [PARTS-1:0] part_ready_o,
    output logic [PARTS-1:0] part_open_o,  // as part_ready_o, cap and ACT limit aside
    output logic [PARTS-1:0] port_ready_o
);

  localparam int unsigned NUM_RELEASE = 2;
  localparam int unsigned SUM_W = QCOUNT_W + PART_W + 1;
  localparam int unsigned POOL_W = SUM_W + 1;

  logic        [ PARTS-1:0][QCOUNT_W-1:0] occupancy_q;
  logic        [ PARTS-1:0][QCOUNT_W-1:0] occupancy_d;
  logic        [ PARTS-1:0][QCOUNT_W-1:0] term_q;  // max(occupancy, reserve)
  logic        [ PARTS-1:0][QCOUNT_W-1:0] term_d;
  logic        [ PARTS-1:0]               below_reserve_d;
  logic        [ PARTS-1:0]               take_raises;  // a take would raise max(occupancy, reserve)
  logic                                   pool_taken;
  logic        [ SUM_W-1:0]               term_sum;
  logic signed [POOL_W-1:0]               pool;
  logic                                   pool_open_d;
  logic        [ PARTS-1:0]               part_ready_d;
  logic        [ PARTS-1:0]               part_ready_q;
  logic        [ PARTS-1:0]               part_open_d;
  logic        [ PARTS-1:0]               part_open_q;
  logic        [ PARTS-1:0]               port_ready_d;
  logic        [ PARTS-1:0]               port_ready_q;

  // NEXT OCCUPANCY
  // The accepted request arrives late in the cycle, so both outcomes are formed from
  // registered state and the request only selects between them.
  always_comb begin
    for (int unsigned part = 0; part < PARTS; part++) begin
      logic [QCOUNT_W-1:0] released;
      logic [QCOUNT_W-1:0] hold;
      logic [QCOUNT_W-1:0] grown;
      logic [QCOUNT_W-1:0] reserve;
      logic                alloc_here;

      released = '0;
      for (int unsigned port = 0; port < NUM_RELEASE; port++) begin
        if (release_valid_i[port] && release_part_i[port] == PART_W'(part)) begin
          released = released + QCOUNT_W'(1);
        end
      end

      hold = occupancy_q[part] - released;
      grown = hold + QCOUNT_W'(1);
      reserve = QCOUNT_W'(reserve_i[part]);
      alloc_here = alloc_valid_i && alloc_part_i == PART_W'(part);

      occupancy_d[part] = alloc_here ? grown : hold;
      take_raises[part] = alloc_here && (hold >= reserve);
      below_reserve_d[part] = alloc_here ? (grown < reserve) : (hold < reserve);
      if (alloc_here) begin
        term_d[part] = (grown > reserve) ? grown : reserve;
      end else begin
        term_d[part] = (hold > reserve) ? hold : reserve;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_q <= '0;
      term_q <= '0;
    end else begin
      occupancy_q <= occupancy_d;
      term_q <= term_d;
    end
  end

  // SHARED POOL
  // The pool is taken from this cycle's registered terms. A request accepted now above its
  // reserve takes one pool entry before the terms see it, so it counts against the pool here.
  // Balanced adder tree over the partitions, level by level.
  localparam int unsigned SUM_LEVELS = $clog2(PARTS);

  logic [SUM_LEVELS:0][PARTS-1:0][SUM_W-1:0] partial_sum;

  always_comb begin
    partial_sum = '0;
    for (int unsigned part = 0; part < PARTS; part++) begin
      partial_sum[0][part] = SUM_W'(term_q[part]);
    end
    for (int unsigned level = 0; level < SUM_LEVELS; level++) begin
      for (int unsigned node = 0; node < (PARTS >> (level + 1)); node++) begin
        partial_sum[level+1][node] = partial_sum[level][2*node] + partial_sum[level][2*node+1];
      end
    end
  end

  assign term_sum = partial_sum[SUM_LEVELS][0];

  assign pool = $signed(POOL_W'(SIZE)) - $signed(POOL_W'(term_sum));
  assign pool_taken = |take_raises;
  assign pool_open_d = pool_taken ? (pool > $signed(POOL_W'(1))) : (pool > $signed(POOL_W'(0)));

  // READY BITS
  always_comb begin
    for (int unsigned part = 0; part < PARTS; part++) begin
      part_open_d[part] = enable_i && room_next_i && (below_reserve_d[part] || pool_open_d);
      part_ready_d[part] = enable_i && room_next_i
          && (below_reserve_d[part]
              || (pool_open_d && !capped_i[part] && !act_limited_i[part]));
    end
  end

  // The port copy is set only while the channel will take a request, so a set
  // port bit also promises the AXI handshake.
  assign port_ready_d = (part_ready_d | {PARTS{port_any_next_i}}) & {PARTS{port_open_next_i}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_ready_q <= '0;
      part_open_q  <= '0;
      port_ready_q <= '0;
    end else begin
      part_ready_q <= part_ready_d;
      part_open_q  <= part_open_d;
      port_ready_q <= port_ready_d;
    end
  end

  assign part_ready_o = part_ready_q;
  assign part_open_o  = part_open_q;
  assign port_ready_o = port_ready_q;

endmodule
