// Slot maps for re-pairing

`include "cor_assert.svh"

module cor_repair_map
  import cor_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8,
    parameter int unsigned NUM_PAIRS = NUM_SLOTS / 2,
    parameter int unsigned NUM_LANES = 2 * NUM_PAIRS
) (
    input  logic                                clk_i,
    // The assertions' disable iff reads the asynchronous reset as a plain signal.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [NUM_PAIRS-1:0]                faulty_i,
    input  logic                                refresh_i,
    output logic [MAX_SLOTS-1:0][NUM_PAIRS-1:0] pair_sel_o,
    output logic [MAX_SLOTS-1:0][NUM_LANES-1:0] lane_sel_o,
    output logic [MAX_SLOTS-1:0][MAX_SLOTS-1:0] pair_clash_o,
    output logic [MAX_SLOTS-1:0][MAX_SLOTS-1:0] lane_clash_o,
    output logic                                busy_o
);

  localparam int unsigned NUM_PATTERNS = 2 ** NUM_PAIRS;
  localparam int unsigned MAC_PAIRS = (NUM_PAIRS < 2) ? NUM_PAIRS : 2;
  localparam int unsigned NUM_MEM = (NUM_SLOTS == 2) ? 1 : 2;
  localparam int unsigned PAIR_BITS = (NUM_PAIRS > 1) ? $clog2(NUM_PAIRS) : 1;
  localparam int unsigned LANE_BITS = $clog2(NUM_LANES);

  `COR_STATIC_ASSERT(g_check_size, NUM_SLOTS == NUM_LANES && NUM_SLOTS <= MAX_SLOTS,
                     "cor_repair_map: the paired scheme has one lane per slot")

  typedef logic [NUM_SLOTS-1:0][PAIR_BITS-1:0] pair_map_t;
  typedef logic [NUM_SLOTS-1:0][LANE_BITS-1:0] lane_map_t;

  // Classify slots and lanes
  function automatic int unsigned pair_of(int unsigned lane);
    return (lane >= NUM_PAIRS) ? lane - NUM_PAIRS : lane;
  endfunction

  function automatic bit needs_units(int unsigned slot);
    return pair_of(slot) < MAC_PAIRS;
  endfunction

  // Substitute a healthy pair with the units the slot may need. A lower-half slot takes the
  // highest such pair and an upper-half slot the lowest, so the two halves spread apart.
  function automatic int unsigned pick_pair(int unsigned slot, logic [NUM_PAIRS-1:0] faulty);
    int unsigned home;
    int unsigned limit;
    int unsigned choice;
    home   = pair_of(slot);
    limit  = needs_units(slot) ? MAC_PAIRS : NUM_PAIRS;
    choice = home;
    if (faulty[home]) begin
      for (int unsigned step = 0; step < limit; step++) begin
        int unsigned pair;
        pair = (slot < NUM_PAIRS) ? limit - 1 - step : step;
        if (!faulty[pair] && choice == home) begin
          choice = pair;
        end
      end
    end
    return choice;
  endfunction

  // Substitute a healthy lane in the same way. Memory slots need a main lane with a DTCM port
  // and multiply slots a lane with a multiply-accumulate unit.
  function automatic int unsigned pick_lane(int unsigned slot, logic [NUM_PAIRS-1:0] faulty);
    int unsigned choice;
    choice = slot;
    if (faulty[pair_of(slot)]) begin
      for (int unsigned step = 0; step < NUM_LANES; step++) begin
        int unsigned lane;
        bit capable;
        lane = (slot < NUM_PAIRS) ? NUM_LANES - 1 - step : step;
        capable = slot < NUM_MEM ? lane < NUM_MEM : !needs_units(slot) || pair_of(lane) < MAC_PAIRS;
        if (capable && !faulty[pair_of(lane)] && choice == slot) begin
          choice = lane;
        end
      end
    end
    return choice;
  endfunction

  // Tabulate both maps for every faulty-pair vector
  typedef pair_map_t [NUM_PATTERNS-1:0] pair_table_t;
  typedef lane_map_t [NUM_PATTERNS-1:0] lane_table_t;

  function automatic pair_table_t build_pair_table();
    pair_table_t table_out;
    for (int unsigned pattern = 0; pattern < NUM_PATTERNS; pattern++) begin
      for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
        table_out[pattern][slot] = PAIR_BITS'(pick_pair(slot, NUM_PAIRS'(pattern)));
      end
    end
    return table_out;
  endfunction

  function automatic lane_table_t build_lane_table();
    lane_table_t table_out;
    for (int unsigned pattern = 0; pattern < NUM_PATTERNS; pattern++) begin
      for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
        table_out[pattern][slot] = LANE_BITS'(pick_lane(slot, NUM_PAIRS'(pattern)));
      end
    end
    return table_out;
  endfunction

  localparam pair_table_t PAIR_TABLE = build_pair_table();
  localparam lane_table_t LANE_TABLE = build_lane_table();

  // Reload the maps after reset, when the vector changes, and on every withhold to scrub them
  logic                                     loaded_q;
  logic      [NUM_PAIRS-1:0]                snapshot_q;
  logic                                     changed;
  logic                                     changed_q;
  pair_map_t                                pair_map;
  lane_map_t                                lane_map;
  logic      [MAX_SLOTS-1:0][NUM_PAIRS-1:0] pair_onehot;
  logic      [MAX_SLOTS-1:0][NUM_LANES-1:0] lane_onehot;
  logic      [MAX_SLOTS-1:0][NUM_PAIRS-1:0] pair_sel_q;
  logic      [MAX_SLOTS-1:0][NUM_LANES-1:0] lane_sel_q;

  assign changed  = !loaded_q || faulty_i != snapshot_q || refresh_i;
  assign pair_map = PAIR_TABLE[faulty_i];
  assign lane_map = LANE_TABLE[faulty_i];

  always_comb begin
    pair_onehot = '0;
    lane_onehot = '0;
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      pair_onehot[slot][pair_map[slot]] = 1'b1;
      lane_onehot[slot][lane_map[slot]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q   <= 1'b0;
      snapshot_q <= '0;
      changed_q  <= 1'b0;
      pair_sel_q <= '0;
      lane_sel_q <= '0;
    end else begin
      changed_q <= changed;
      if (changed) begin
        loaded_q   <= 1'b1;
        snapshot_q <= faulty_i;
        pair_sel_q <= pair_onehot;
        lane_sel_q <= lane_onehot;
      end
    end
  end

  // Precompute which earlier slots a slot clashes with, one cycle after the maps
  logic [MAX_SLOTS-1:0][MAX_SLOTS-1:0] pair_clash_q;
  logic [MAX_SLOTS-1:0][MAX_SLOTS-1:0] lane_clash_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_clash_q <= '0;
      lane_clash_q <= '0;
    end else begin
      for (int unsigned later = 0; later < MAX_SLOTS; later++) begin
        for (int unsigned earlier = 0; earlier < MAX_SLOTS; earlier++) begin
          pair_clash_q[later][earlier] <= earlier < later && |(pair_sel_q[later] & pair_sel_q[earlier]);
          lane_clash_q[later][earlier] <= earlier < later && |(lane_sel_q[later] & lane_sel_q[earlier]);
        end
      end
    end
  end

  assign pair_sel_o   = pair_sel_q;
  assign lane_sel_o   = lane_sel_q;
  assign pair_clash_o = pair_clash_q;
  assign lane_clash_o = lane_clash_q;
  assign busy_o       = changed || changed_q;

  // Recompute handshake
  `COR_ASSERT(map_follows_vector, !busy_o |-> snapshot_q == faulty_i)
  `COR_ASSERT(change_holds_two_cycles, faulty_i != $past(faulty_i) |-> busy_o ##1 busy_o)
  `COR_ASSERT(maps_one_hot, !busy_o |-> $onehot(pair_sel_q[0]) && $onehot(lane_sel_q[0]))
  `COR_ASSERT(maps_stable_when_idle, !busy_o && !$past(busy_o) |-> $stable(pair_sel_q) && $stable
                                     (lane_sel_q))

endmodule
