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
    output role_e [NUM_PAIRS-1:0] role_o,
    output slot_t [NUM_PAIRS-1:0] slot_o,
    output logic  [NUM_PAIRS-1:0] checked_o,
    output grp_t                  grp_o,
    output logic  [MAX_SLOTS-1:0] active_o,
    output logic  [MAX_SLOTS-1:0] group_slots_o,
    output logic                  second_o,
    output logic                  more_o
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

  // Hold the split state and the bundle mode in this copy
  logic  second_q;
  mode_e mode_q;
  mode_e mode_now;
  mode_e mode_norm;

  assign mode_norm = (SCHEME == SCHEME_DEDICATED || mode_i == mode_e'(2'd3)) ? MODE_MANDATORY
                                                                               : mode_i;
  assign mode_now = second_q ? mode_q : mode_norm;

  // Decide the split in parallel from the upper slots
  logic upper_busy;
  logic enter_upper;
  logic split;
  logic upper_group;

  assign upper_busy = |(active[MAX_SLOTS-1:0] >> HALF);
  assign enter_upper = resume >= slot_t'(HALF);
  assign split       = SCHEME == SCHEME_PAIRED && mode_now == MODE_MANDATORY && !enter_upper
                       && upper_busy;
  assign upper_group = second_q || (SCHEME == SCHEME_PAIRED && mode_now == MODE_MANDATORY
                                    && enter_upper);

  assign more_o = split && !second_q;
  assign second_o = second_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q <= 1'b0;
      mode_q   <= MODE_MANDATORY;
    end else if (kill_i) begin
      second_q <= 1'b0;
    end else if (valid_i && issue_i) begin
      second_q <= more_o;
      if (!second_q) begin
        mode_q <= mode_norm;
      end
    end
  end

  // Fill the required pairs from the mode and the issued slots, apart from the lane roles
  logic [MAX_PAIRS-1:0] req_pairs;

  always_comb begin
    req_pairs = '0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      unique case (mode_now)
        MODE_OFF: req_pairs[p] = 1'b0;
        MODE_OPPORTUNISTIC: req_pairs[p] = active[p] && !active[p+NUM_PAIRS];
        default: req_pairs[p] = upper_group ? active[p+NUM_PAIRS] : active[p];
      endcase
    end
  end

  // Fill the group record
  slot_t first_slot;
  slot_t last_slot;

  assign first_slot = second_q ? slot_t'(HALF) : resume;
  assign last_slot  = more_o ? slot_t'(HALF - 1) : slot_t'(NUM_SLOTS - 1);

  always_comb begin
    grp_o            = '0;
    grp_o.bundle_pc  = bundle_pc;
    grp_o.first_slot = first_slot;
    grp_o.last_slot  = last_slot;
    grp_o.next_pc    = bundle_pc + (more_o ? word_t'(4 * HALF) : word_t'(BUNDLE_BYTES));
    grp_o.mode       = mode_now;
    grp_o.req_pairs  = req_pairs;
    grp_o.split      = split || second_q;
    grp_o.second     = second_q;
    grp_o.bundle_end = !more_o;
  end

  // Mark the slots of this group
  logic [MAX_SLOTS-1:0] from_first;
  logic [MAX_SLOTS-1:0] to_last;

  assign from_first    = {MAX_SLOTS{1'b1}} << first_slot;
  assign to_last       = {MAX_SLOTS{1'b1}} >> (slot_t'(MAX_SLOTS - 1) - last_slot);
  assign group_slots_o = active & from_first & to_last;

  assign active_o      = active;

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
            if (active[LANE]) begin
              role_o[p] = ROLE_MAIN;
              slot_o[p] = slot_t'(LANE);
            end
          end
          MODE_OPPORTUNISTIC: begin
            if (!SHADOW) begin
              if (active[LOW]) begin
                role_o[p]    = ROLE_MAIN;
                slot_o[p]    = slot_t'(LOW);
                checked_o[p] = !active[HIGH];
              end
            end else if (active[HIGH]) begin
              role_o[p] = ROLE_MAIN;
              slot_o[p] = slot_t'(HIGH);
            end else if (active[LOW]) begin
              role_o[p]    = ROLE_SHADOW;
              slot_o[p]    = slot_t'(LOW);
              checked_o[p] = 1'b1;
            end
          end
          default: begin
            if (upper_group ? active[HIGH] : active[LOW]) begin
              role_o[p]    = SHADOW ? ROLE_SHADOW : ROLE_MAIN;
              slot_o[p]    = upper_group ? slot_t'(HIGH) : slot_t'(LOW);
              checked_o[p] = 1'b1;
            end
          end
        endcase
      end
    end
  end

  // Split state invariants
  `COR_ASSERT(second_only_after_first, second_q |-> $past(valid_i && issue_i && !kill_i) || $past
                                       (second_q))
  `COR_ASSERT(second_is_mandatory, second_q |-> mode_q == MODE_MANDATORY)
  `COR_ASSERT(group_range_ordered, valid_i |-> first_slot <= last_slot)

endmodule
