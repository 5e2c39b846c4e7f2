// Issue group steering, one copy

`include "cor_assert.svh"

module cor_steer
  import cor_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8,
    parameter scheme_e     SCHEME    = SCHEME_PAIRED,
    parameter bit          SHADOW    = 1'b0,
    parameter int unsigned NUM_LANES = (SCHEME == SCHEME_PAIRED) ? NUM_SLOTS : 2 * NUM_SLOTS,
    parameter int unsigned NUM_PAIRS = NUM_LANES / 2
) (
    input  logic                  clk_i,
    // The assertions' disable iff reads the asynchronous reset as a plain signal.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                  valid_i,
    input  word_t                 pc_i,
    // Slot vectors are sized for the largest build.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cw32_t [MAX_SLOTS-1:0] cw_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  fault_i,
    input  mode_e                 mode_i,
    input  logic                  issue_i,
    input  logic                  kill_i,
    input  logic  [NUM_PAIRS-1:0] faulty_i,
    input  logic                  refresh_i,
    output role_e [NUM_PAIRS-1:0] role_o,
    output slot_t [NUM_PAIRS-1:0] slot_o,
    output logic  [NUM_PAIRS-1:0] checked_o,
    output grp_t                  grp_o,
    output logic  [MAX_SLOTS-1:0] active_o,
    output logic  [MAX_SLOTS-1:0] group_slots_o,
    output logic                  second_o,
    output logic                  more_o,
    output logic                  busy_o
);

  localparam int unsigned SLOT_BITS = $clog2(NUM_SLOTS);
  localparam int unsigned BUNDLE_BYTES = 4 * NUM_SLOTS;
  localparam int unsigned HALF = NUM_SLOTS / 2;

  `COR_STATIC_ASSERT(
      gen_slots_check,
      NUM_SLOTS == 2 || NUM_SLOTS == 4 || (NUM_SLOTS == 8 && SCHEME == SCHEME_PAIRED),
      "cor_steer: unsupported NUM_SLOTS for this scheme")

  // Locate the bundle and the resume slot
  word_t bundle_pc;
  slot_t resume;

  assign bundle_pc = pc_i & ~word_t'(BUNDLE_BYTES - 1);
  assign resume    = slot_t'(pc_i[2+:SLOT_BITS]);

  // Recompute the NOP flags from the held codewords. A flip in a predecoded flag could
  // otherwise drop a live slot with both copies agreeing.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MAX_SLOTS-1:0] from_resume;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MAX_SLOTS-1:0] active;

  assign from_resume = {MAX_SLOTS{1'b1}} << resume;

  for (genvar s = 0; s < MAX_SLOTS; s++) begin : gen_active
    if (s < NUM_SLOTS) begin : gen_used
      logic nop;
      assign nop       = (cw_i[s] == cor_secded_pkg::NOP_CW) && !fault_i;
      assign active[s] = from_resume[s] && !nop;
    end else begin : gen_unused
      assign active[s] = 1'b0;
    end
  end

  // Hold the continuation state and the bundle mode in this copy
  logic  more_q;
  logic  later_q;
  slot_t start_q;
  mode_e mode_q;
  mode_e mode_now;
  mode_e mode_norm;

  assign mode_norm = (SCHEME == SCHEME_DEDICATED || mode_i == mode_e'(2'd3)) ? MODE_MANDATORY
                                                                               : mode_i;
  assign mode_now = more_q ? mode_q : mode_norm;

  // Slots still to issue from the first slot of this group
  slot_t                 first_slot;
  logic  [MAX_SLOTS-1:0] live;

  assign first_slot = more_q ? start_q : resume;
  assign live       = active & ({MAX_SLOTS{1'b1}} << first_slot);

  // Slot maps of this copy
  logic [MAX_SLOTS-1:0][NUM_PAIRS-1:0] pair_sel;
  logic [MAX_SLOTS-1:0][NUM_LANES-1:0] lane_sel;
  logic [MAX_SLOTS-1:0][MAX_SLOTS-1:0] pair_clash;
  logic [MAX_SLOTS-1:0][MAX_SLOTS-1:0] lane_clash;
  logic                                map_busy;

  if (SCHEME == SCHEME_PAIRED) begin : gen_map
    cor_repair_map #(
        .NUM_SLOTS(NUM_SLOTS),
        .NUM_PAIRS(NUM_PAIRS),
        .NUM_LANES(NUM_LANES)
    ) u_map (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .faulty_i    (faulty_i),
        .refresh_i   (refresh_i),
        .pair_sel_o  (pair_sel),
        .lane_sel_o  (lane_sel),
        .pair_clash_o(pair_clash),
        .lane_clash_o(lane_clash),
        .busy_o      (map_busy)
    );
  end else begin : gen_no_map
    // The dedicated scheme does not re-pair: a faulty pair is fatal.
    logic unused_map;
    assign unused_map = ^{faulty_i, refresh_i};
    assign pair_sel   = '0;
    assign lane_sel   = '0;
    assign pair_clash = '0;
    assign lane_clash = '0;
    assign map_busy   = 1'b0;
  end

  assign busy_o = map_busy;

  // Find where the group stops. A slot stops it when an earlier live slot of the group maps
  // to the same pair (mandatory) or lane (off and opportunistic). Mandatory mode also stops at
  // the middle of the bundle when the upper half is live, as the healthy split does.
  // Slot 0 never stops a group, and the dedicated scheme reads no scan signal.
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [MAX_SLOTS-1:0][MAX_SLOTS-1:0] clash;
  logic                                 middle;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 upper_busy;
  logic  [MAX_SLOTS-1:0]                stop;
  logic  [MAX_SLOTS-1:0]                stop_first;
  slot_t                                stop_slot;
  logic                                 more;

  assign clash = (mode_now == MODE_MANDATORY) ? pair_clash : lane_clash;
  assign upper_busy = |(live >> HALF);
  assign middle     = SCHEME == SCHEME_PAIRED && mode_now == MODE_MANDATORY
                      && first_slot < slot_t'(HALF) && upper_busy;

  for (genvar s = 0; s < MAX_SLOTS; s++) begin : gen_stop
    if (SCHEME == SCHEME_PAIRED && s > 0 && s < NUM_SLOTS) begin : gen_scan
      assign stop[s] = (live[s] && |(live & clash[s])) || (s == HALF && middle);
    end else begin : gen_none
      assign stop[s] = 1'b0;
    end
  end

  assign stop_first = stop & ~(stop - 1'b1);
  assign more       = |stop;

  always_comb begin
    stop_slot = '0;
    for (int unsigned s = 0; s < MAX_SLOTS; s++) begin
      if (stop_first[s]) begin
        stop_slot = stop_slot | slot_t'(s);
      end
    end
  end

  assign more_o   = more;
  assign second_o = more_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      more_q  <= 1'b0;
      later_q <= 1'b0;
      start_q <= '0;
      mode_q  <= MODE_MANDATORY;
    end else if (kill_i) begin
      more_q  <= 1'b0;
      later_q <= 1'b0;
    end else if (valid_i && issue_i) begin
      more_q  <= more;
      later_q <= more && more_q;
      if (more) begin
        start_q <= stop_slot;
      end
      if (!more_q) begin
        mode_q <= mode_norm;
      end
    end
  end

  // Fill the group record
  slot_t                 last_slot;
  logic  [MAX_SLOTS-1:0] in_group;

  assign last_slot     = more ? stop_slot - 1'b1 : slot_t'(NUM_SLOTS - 1);
  assign in_group      = live & (more ? stop_first - 1'b1 : {MAX_SLOTS{1'b1}});
  assign group_slots_o = in_group;
  assign active_o      = active;

  // Fill the required pairs from the mode, the group's slots and the maps, apart from the lane
  // roles, so a fault in the role logic leaves a required pair without its compare
  logic [MAX_PAIRS-1:0] req_pairs;
  logic [NUM_PAIRS-1:0] req_mapped;
  logic [NUM_LANES-1:0] req_lanes;

  always_comb begin
    req_mapped = '0;
    req_lanes  = '0;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      if (in_group[s]) begin
        req_mapped = req_mapped | pair_sel[s];
        req_lanes  = req_lanes | lane_sel[s];
      end
    end
    req_pairs = '0;
    for (int unsigned p = 0; p < NUM_PAIRS; p++) begin
      if (SCHEME == SCHEME_DEDICATED) begin
        req_pairs[p] = in_group[p];
      end else begin
        unique case (mode_now)
          MODE_OFF: req_pairs[p] = 1'b0;
          MODE_OPPORTUNISTIC: req_pairs[p] = req_lanes[p] && !req_lanes[p+NUM_PAIRS];
          default: req_pairs[p] = req_mapped[p];
        endcase
      end
    end
  end

  always_comb begin
    grp_o = '0;
    grp_o.bundle_pc = bundle_pc;
    grp_o.first_slot = first_slot;
    grp_o.last_slot = last_slot;
    grp_o.next_pc    = more ? bundle_pc | word_t'({stop_slot, 2'b00})
                            : bundle_pc + word_t'(BUNDLE_BYTES);
    grp_o.mode = mode_now;
    grp_o.req_pairs = req_pairs;
    grp_o.split = more || more_q;
    // Mark only the second group. The third and fourth groups of a re-paired bundle then use
    // the first divider engine and skip no memory step, as an unsplit bundle does.
    grp_o.second = more_q && !later_q;
    grp_o.bundle_end = !more;
  end

  // Select the slot of each lane through the maps
  logic [NUM_LANES-1:0][MAX_SLOTS-1:0] on_lane;
  logic [NUM_PAIRS-1:0][MAX_SLOTS-1:0] on_pair;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_LANES-1:0]                lane_used;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      for (int unsigned s = 0; s < MAX_SLOTS; s++) begin
        on_lane[l][s] = in_group[s] && lane_sel[s][l];
      end
      lane_used[l] = |on_lane[l];
    end
    for (int unsigned p = 0; p < NUM_PAIRS; p++) begin
      for (int unsigned s = 0; s < MAX_SLOTS; s++) begin
        on_pair[p][s] = in_group[s] && pair_sel[s][p];
      end
    end
  end

  function automatic slot_t encode(logic [MAX_SLOTS-1:0] onehot);
    slot_t index;
    index = '0;
    for (int unsigned s = 0; s < MAX_SLOTS; s++) begin
      if (onehot[s]) begin
        index = index | slot_t'(s);
      end
    end
    return index;
  endfunction

  // Assign each lane of this side
  for (genvar p = 0; p < NUM_PAIRS; p++) begin : gen_lane
    localparam int unsigned LANE = SHADOW ? p + NUM_PAIRS : p;

    if (SCHEME == SCHEME_DEDICATED) begin : gen_dedicated
      assign role_o[p]    = !active[p] ? ROLE_IDLE : SHADOW ? ROLE_SHADOW : ROLE_MAIN;
      assign slot_o[p]    = active[p] ? slot_t'(p) : '0;
      assign checked_o[p] = active[p];
    end else begin : gen_paired
      localparam int unsigned LOW = p;
      localparam int unsigned HIGH = p + NUM_PAIRS;

      always_comb begin
        role_o[p]    = ROLE_IDLE;
        slot_o[p]    = '0;
        checked_o[p] = 1'b0;
        unique case (mode_now)
          MODE_OFF: begin
            if (lane_used[LANE]) begin
              role_o[p] = ROLE_MAIN;
              slot_o[p] = encode(on_lane[LANE]);
            end
          end
          MODE_OPPORTUNISTIC: begin
            if (lane_used[LANE]) begin
              role_o[p]    = ROLE_MAIN;
              slot_o[p]    = encode(on_lane[LANE]);
              checked_o[p] = !SHADOW && !lane_used[HIGH];
            end else if (SHADOW && lane_used[LOW]) begin
              role_o[p]    = ROLE_SHADOW;
              slot_o[p]    = encode(on_lane[LOW]);
              checked_o[p] = 1'b1;
            end
          end
          default: begin
            if (|on_pair[p]) begin
              role_o[p]    = SHADOW ? ROLE_SHADOW : ROLE_MAIN;
              slot_o[p]    = encode(on_pair[p]);
              checked_o[p] = 1'b1;
            end
          end
        endcase
      end
    end
  end

  // Group and map invariants, for the assertions only
`ifndef SYNTHESIS
  logic [NUM_LANES-1:0] lane_one;
  logic [NUM_PAIRS-1:0] pair_one;
  logic [NUM_PAIRS-1:0] faulty_busy;

  always_comb begin
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      lane_one[l] = $onehot0(on_lane[l]);
    end
    for (int unsigned p = 0; p < NUM_PAIRS; p++) begin
      pair_one[p]    = $onehot0(on_pair[p]);
      faulty_busy[p] = faulty_i[p] && role_o[p] != ROLE_IDLE;
    end
  end
`endif

  `COR_ASSERT(second_only_after_first, more_q |-> $past(valid_i && issue_i && !kill_i) || $past
                                       (more_q))
  `COR_ASSERT(healthy_split_is_mandatory, more_q && faulty_i == '0 |-> mode_q == MODE_MANDATORY)
  `COR_ASSERT(later_groups_only_repaired, later_q |-> more_q && faulty_i != '0)
  `COR_ASSERT(group_range_ordered, valid_i |-> first_slot <= last_slot)
  `COR_ASSERT(next_group_follows,
              valid_i && issue_i && !kill_i && more |=> more_q && start_q == $past(last_slot)
              + 1'b1)
  `COR_ASSERT(continues_above_resume, valid_i && more_q |-> start_q > resume)
  `COR_ASSERT(no_issue_while_mapping, valid_i && issue_i |-> !busy_o)
  `COR_ASSERT(one_slot_per_lane,
              valid_i && !busy_o |-> (mode_now == MODE_MANDATORY ? &pair_one : &lane_one))
  `COR_ASSERT(faulty_pair_idle, valid_i && issue_i |-> faulty_busy == '0)

endmodule
