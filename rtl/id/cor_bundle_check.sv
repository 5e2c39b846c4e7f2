// Bundle rule check

`include "cor_assert.svh"

module cor_bundle_check
  import cor_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8,
    parameter scheme_e     SCHEME    = SCHEME_PAIRED
) (
    // Slot vectors are sized for the largest build.
    /* verilator lint_off UNUSEDSIGNAL */
    input  dec_t [MAX_SLOTS-1:0] dec_i,
    input  logic [MAX_SLOTS-1:0] active_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [MAX_SLOTS-1:0] violation_o,
    output logic [MAX_SLOTS-1:0] first_violation_o
);

  localparam int unsigned NUM_LANES = (SCHEME == SCHEME_PAIRED) ? NUM_SLOTS : 2 * NUM_SLOTS;
  localparam int unsigned NUM_PAIRS = NUM_LANES / 2;

  `COR_STATIC_ASSERT(
      gen_slots_check,
      NUM_SLOTS == 2 || NUM_SLOTS == 4 || (NUM_SLOTS == 8 && SCHEME == SCHEME_PAIRED),
      "cor_bundle_check: unsupported NUM_SLOTS for this scheme")

  // Mark memory and multiply slots
  function automatic logic [MAX_SLOTS-1:0] memory_slots();
    logic [MAX_SLOTS-1:0] slots;
    slots    = '0;
    slots[0] = 1'b1;
    slots[1] = !(SCHEME == SCHEME_PAIRED && NUM_SLOTS == 2);
    return slots;
  endfunction

  function automatic logic [MAX_SLOTS-1:0] multiply_slots();
    logic [MAX_SLOTS-1:0] slots;
    slots    = '0;
    slots[0] = 1'b1;
    slots[1] = 1'b1;
    if (SCHEME == SCHEME_PAIRED) begin
      slots[NUM_PAIRS]   = 1'b1;
      slots[NUM_PAIRS+1] = 1'b1;
    end
    return slots;
  endfunction

  localparam logic [MAX_SLOTS-1:0] MEMORY_SLOTS = memory_slots();
  localparam logic [MAX_SLOTS-1:0] MULTIPLY_SLOTS = multiply_slots();

  // Classify each slot
  logic [NUM_SLOTS-1:0] control_op;
  logic [NUM_SLOTS-1:0] memory_op;
  logic [NUM_SLOTS-1:0] multiply_op;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : gen_class
    assign control_op[s]  = dec_i[s].fu inside {FU_BRANCH, FU_SYS};
    assign memory_op[s]   = dec_i[s].fu == FU_MEM;
    assign multiply_op[s] = dec_i[s].fu inside {FU_MUL, FU_DIV};
  end

  // Find readers of registers that another slot writes
  logic [NUM_SLOTS-1:0] reads_written;

  for (genvar reader = 0; reader < NUM_SLOTS; reader++) begin : gen_reader
    logic [NUM_SLOTS-1:0] hit;
    for (genvar writer = 0; writer < NUM_SLOTS; writer++) begin : gen_writer
      if (writer == reader) begin : gen_self
        assign hit[writer] = 1'b0;
      end else begin : gen_other
        logic gpr_write;
        logic acc_write;
        assign gpr_write = active_i[writer] && dec_i[writer].rd_we;
        assign acc_write = active_i[writer] && dec_i[writer].acc_we;
        assign hit[writer] =
            (gpr_write && dec_i[reader].rs1_re && dec_i[reader].rs1 == dec_i[writer].rd)
            || (gpr_write && dec_i[reader].rs2_re && dec_i[reader].rs2 == dec_i[writer].rd)
            || (acc_write && dec_i[reader].acc_re && dec_i[reader].acc == dec_i[writer].acc);
      end
    end
    assign reads_written[reader] = |hit;
  end

  // Combine the rules per slot
  for (genvar s = 0; s < MAX_SLOTS; s++) begin : gen_slot
    if (s < NUM_SLOTS) begin : gen_used
      logic last_slot;
      assign last_slot = s == NUM_SLOTS - 1;
      assign violation_o[s] = active_i[s] && (reads_written[s]
                              || (control_op[s] && !last_slot)
                              || (memory_op[s] && !MEMORY_SLOTS[s])
                              || (multiply_op[s] && !MULTIPLY_SLOTS[s]));
    end else begin : gen_unused
      assign violation_o[s] = 1'b0;
    end
  end

  // Keep the lowest offending slot
  assign first_violation_o = violation_o & ~(violation_o - 1'b1);

endmodule
