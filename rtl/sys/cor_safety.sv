// Safety manager

`include "cor_assert.svh"

// The assertions sample the reset in their disable condition.
/* verilator lint_off SYNCASYNCNET */

module cor_safety
  import cor_pkg::*;
#(
    parameter int unsigned NUM_PAIRS = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Register target. The select is implied by the write strobe, and the configuration
    // slave reads the response only while it selects this target.
    /* verilator lint_off UNUSEDSIGNAL */
    input  reg_req_t reg_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg_rsp_t reg_rsp_o,

    // Events and state from the core. The core reports a bus write error beside its syndrome,
    // and this unit records it.
    /* verilator lint_off UNUSEDSIGNAL */
    input safety_ev_t                 events_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       copy_err_i,
    input logic                       fatal_i,
    input logic       [MAX_PAIRS-1:0] faulty_pairs_i,

    // Limits of the rollback controller
    output logic [3:0] pair_fail_limit_o,
    output logic [3:0] replay_limit_o,

    // Fault outputs
    output logic                 fault_corrected_o,
    output logic                 fault_fatal_o,
    output logic [MAX_PAIRS-1:0] fault_pairs_o
);

  localparam int unsigned NUM_COUNTERS = 19;
  localparam int unsigned COUNTER_W = 32;
  localparam logic [3:0] PAIR_FAIL_RESET = 4'd3;
  localparam logic [3:0] REPLAY_RESET = 4'd8;

  // Register offsets inside the safety window
  localparam logic [8:0] OFF_LIMITS = 9'h000;
  localparam logic [8:0] OFF_FAULTY = 9'h004;
  localparam logic [8:0] OFF_CLEAR = 9'h008;
  localparam logic [8:0] OFF_FIRST = 9'h010;
  localparam logic [8:0] OFF_FIRST_PC = 9'h014;
  localparam logic [8:0] OFF_LAST = 9'h018;
  localparam logic [8:0] OFF_LAST_PC = 9'h01c;
  localparam logic [8:0] OFF_COUNTERS = 9'h040;
  localparam logic [8:0] OFF_COUNTERS_END = OFF_COUNTERS + 9'(4 * NUM_COUNTERS);

  // Counter order, one word each from OFF_COUNTERS
  typedef enum logic [4:0] {
    CNT_MISMATCH0 = 5'd0,
    CNT_MISMATCH1 = 5'd1,
    CNT_MISMATCH2 = 5'd2,
    CNT_MISMATCH3 = 5'd3,
    CNT_REPLAY = 5'd4,
    CNT_GPR_CORR = 5'd5,
    CNT_GPR_UNCORR = 5'd6,
    CNT_ACC_CORR = 5'd7,
    CNT_ACC_UNCORR = 5'd8,
    CNT_ITCM_CORR = 5'd9,
    CNT_ITCM_UNCORR = 5'd10,
    CNT_DTCM_CORR = 5'd11,
    CNT_DTCM_UNCORR = 5'd12,
    CNT_ICACHE_PARITY = 5'd13,
    CNT_FAULTY_PAIRS = 5'd14,
    CNT_SELFTEST_FAIL = 5'd15,
    CNT_COPY_FIX = 5'd16,
    CNT_PHASE_PARITY = 5'd17,
    CNT_BUS_WRITE = 5'd18
  } counter_e;

  // Syndrome register layout
  typedef struct packed {
    logic valid;
    logic [2:0] zero_hi;
    field_mask_t mask;
    logic [5:0] zero_mid;
    logic [PAIR_W-1:0] pair;
    logic [3:0] zero_lo;
    syn_cause_e cause;
  } syndrome_word_t;

  // Decode the access
  logic [8:0] offset;
  logic hit_limits;
  logic hit_faulty;
  logic hit_clear;
  logic hit_first;
  logic hit_first_pc;
  logic hit_last;
  logic hit_last_pc;
  logic hit_counter;
  logic mapped;
  logic read_only;
  counter_e counter_index;

  assign offset = reg_req_i.addr[8:0];
  assign hit_limits = offset == OFF_LIMITS;
  assign hit_faulty = offset == OFF_FAULTY;
  assign hit_clear = offset == OFF_CLEAR;
  assign hit_first = offset == OFF_FIRST;
  assign hit_first_pc = offset == OFF_FIRST_PC;
  assign hit_last = offset == OFF_LAST;
  assign hit_last_pc = offset == OFF_LAST_PC;
  assign hit_counter = offset >= OFF_COUNTERS && offset < OFF_COUNTERS_END && offset[1:0] == 2'b00;
  assign counter_index = counter_e'(offset[7:2] - OFF_COUNTERS[7:2]);
  assign mapped = hit_limits || hit_faulty || hit_clear || hit_first || hit_first_pc || hit_last
                  || hit_last_pc || hit_counter;
  assign read_only = hit_faulty || hit_first || hit_first_pc || hit_last || hit_last_pc
                     || hit_counter;

  // Decode the write from its registered address
  logic write_limits;
  logic clear_syndromes;
  logic clear_counters;

  assign write_limits = reg_req_i.commit && reg_req_i.waddr[8:0] == OFF_LIMITS;
  assign clear_syndromes = reg_req_i.commit && reg_req_i.waddr[8:0] == OFF_CLEAR
      && reg_req_i.strb[0] && reg_req_i.wdata[0];
  assign clear_counters = reg_req_i.commit && reg_req_i.waddr[8:0] == OFF_CLEAR
      && reg_req_i.strb[0] && reg_req_i.wdata[1];

  // Copy disagreements of this unit's own registers
  localparam int unsigned NUM_COPIES_ERR = 7;

  logic [NUM_COPIES_ERR-1:0] own_copy_err;

  // Limits
  logic [15:0] limits_d;
  logic [15:0] limits_q;

  always_comb begin
    limits_d = limits_q;
    if (write_limits && reg_req_i.strb[0]) begin
      limits_d[3:0] = reg_req_i.wdata[3:0];
    end
    if (write_limits && reg_req_i.strb[1]) begin
      limits_d[11:8] = reg_req_i.wdata[11:8];
    end
  end

  cor_tmr_reg #(
      .WIDTH      (16),
      .RESET_VALUE({4'd0, REPLAY_RESET, 4'd0, PAIR_FAIL_RESET})
  ) u_limits (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (limits_d),
      .q_o   (limits_q),
      .err_o (own_copy_err[1])
  );

  assign pair_fail_limit_o = limits_q[3:0];
  assign replay_limit_o = limits_q[11:8];

  // Register the events and the clears, so that the counters see neither the core's decision
  // paths nor the configuration port's decode in the same cycle. Both move one cycle together,
  // so an event in the cycle of a clear is still recorded after it.
  // Mismatch bits of pairs the build does not have are never read
  /* verilator lint_off UNUSEDSIGNAL */
  safety_ev_t events_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic copy_err_q;
  logic clear_syndromes_q;
  logic clear_counters_q;

  cor_tmr_reg #(
      .WIDTH($bits(safety_ev_t) + 3)
  ) u_events (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({events_i, copy_err_i || (|own_copy_err), clear_syndromes, clear_counters}),
      .q_o   ({events_q, copy_err_q, clear_syndromes_q, clear_counters_q}),
      .err_o (own_copy_err[0])
  );

  // Count the registered events
  logic [NUM_COUNTERS-1:0] count_event;

  always_comb begin
    count_event = '0;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      count_event[pair] = events_q.mismatch[pair];
    end
    count_event[CNT_REPLAY] = events_q.replay;
    count_event[CNT_GPR_CORR] = events_q.gpr_corr;
    count_event[CNT_GPR_UNCORR] = events_q.gpr_uncorr;
    count_event[CNT_ACC_CORR] = events_q.acc_corr;
    count_event[CNT_ACC_UNCORR] = events_q.acc_uncorr;
    count_event[CNT_ITCM_CORR] = events_q.itcm_corr;
    count_event[CNT_ITCM_UNCORR] = events_q.itcm_uncorr;
    count_event[CNT_DTCM_CORR] = events_q.dtcm_corr;
    count_event[CNT_DTCM_UNCORR] = events_q.dtcm_uncorr;
    count_event[CNT_ICACHE_PARITY] = events_q.icache_parity;
    count_event[CNT_FAULTY_PAIRS] = events_q.pair_faulty;
    count_event[CNT_SELFTEST_FAIL] = events_q.selftest_fail;
    count_event[CNT_COPY_FIX] = copy_err_q;
    count_event[CNT_PHASE_PARITY] = events_q.phase_parity;
    count_event[CNT_BUS_WRITE] = events_q.bus_write_err;
  end

  // Saturating counters, cleared before the same cycle's event is added
  logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] counter_q;
  logic [NUM_COUNTERS-1:0] counter_err;

  for (genvar index = 0; index < NUM_COUNTERS; index++) begin : g_counter
    logic [COUNTER_W-1:0] base;
    logic [COUNTER_W-1:0] counter_d;

    assign base = clear_counters_q ? '0 : counter_q[index];
    assign counter_d = (count_event[index] && base != '1) ? base + 1'b1 : base;

    cor_tmr_reg #(
        .WIDTH(COUNTER_W)
    ) u_count (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .d_i   (counter_d),
        .q_o   (counter_q[index]),
        .err_o (counter_err[index])
    );
  end

  assign own_copy_err[5] = |counter_err;

  // Bus write error, kept while a withhold, machine check or self-test failure takes the cycle
  logic  core_syndrome;
  logic  bus_pending;
  logic  bus_record;
  word_t bus_addr;
  logic  bus_held_q;
  word_t bus_held_addr_q;
  logic  bus_held_d;
  word_t bus_held_addr_d;

  assign core_syndrome = events_q.syndrome.valid && events_q.syndrome.cause != SYN_PHASE_PARITY;
  assign bus_pending = bus_held_q || events_q.bus_write_err;
  assign bus_addr = bus_held_q ? bus_held_addr_q : events_q.bus_write_addr;
  assign bus_record = bus_pending && !core_syndrome;
  assign bus_held_d = bus_pending && core_syndrome;
  assign bus_held_addr_d = bus_addr;

  cor_tmr_reg #(
      .WIDTH(1 + XLEN)
  ) u_bus_held (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({bus_held_d, bus_held_addr_d}),
      .q_o   ({bus_held_q, bus_held_addr_q}),
      .err_o (own_copy_err[6])
  );

  // First and latest syndrome
  logic record;
  word_t record_pc;
  syndrome_word_t event_word;
  syndrome_word_t first_d;
  syndrome_word_t first_q;
  syndrome_word_t last_d;
  syndrome_word_t last_q;
  word_t first_pc_d;
  word_t first_pc_q;
  word_t last_pc_d;
  word_t last_pc_q;

  always_comb begin
    event_word = '0;
    event_word.valid = 1'b1;
    record = events_q.syndrome.valid;
    record_pc = events_q.syndrome.pc;
    if (bus_record) begin
      event_word.cause = SYN_BUS_WRITE;
      record = 1'b1;
      record_pc = bus_addr;
    end else begin
      event_word.mask  = events_q.syndrome.mask;
      event_word.pair  = events_q.syndrome.pair;
      event_word.cause = events_q.syndrome.cause;
    end

    first_d = clear_syndromes_q ? '0 : first_q;
    first_pc_d = clear_syndromes_q ? '0 : first_pc_q;
    last_d = clear_syndromes_q ? '0 : last_q;
    last_pc_d = clear_syndromes_q ? '0 : last_pc_q;
    if (record) begin
      if (!first_d.valid) begin
        first_d = event_word;
        first_pc_d = record_pc;
      end
      last_d = event_word;
      last_pc_d = record_pc;
    end
  end

  cor_tmr_reg #(
      .WIDTH($bits(syndrome_word_t) + XLEN)
  ) u_first (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({first_d, first_pc_d}),
      .q_o   ({first_q, first_pc_q}),
      .err_o (own_copy_err[2])
  );

  cor_tmr_reg #(
      .WIDTH($bits(syndrome_word_t) + XLEN)
  ) u_last (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({last_d, last_pc_d}),
      .q_o   ({last_q, last_pc_q}),
      .err_o (own_copy_err[3])
  );

  // Read data, answered from the address in the setup phase
  always_comb begin
    reg_rsp_o.rdata = '0;
    reg_rsp_o.err   = !mapped || (reg_req_i.write && read_only);
    if (!reg_req_i.write) begin
      unique case (1'b1)
        hit_limits: reg_rsp_o.rdata = {16'd0, limits_q};
        hit_faulty: reg_rsp_o.rdata = word_t'(fault_pairs_o);
        hit_first: reg_rsp_o.rdata = first_q;
        hit_first_pc: reg_rsp_o.rdata = first_pc_q;
        hit_last: reg_rsp_o.rdata = last_q;
        hit_last_pc: reg_rsp_o.rdata = last_pc_q;
        hit_counter: reg_rsp_o.rdata = counter_q[counter_index];
        default: reg_rsp_o.rdata = '0;
      endcase
    end
  end

  // Fault outputs: a pulse for every recovered error, a level from the first fatal fault
  logic corrected_d;
  logic corrected_q;
  logic fatal_q;
  logic [MAX_PAIRS-1:0] pairs_q;

  assign corrected_d = events_i.replay || events_i.icache_parity;

  cor_tmr_reg #(
      .WIDTH(2 + MAX_PAIRS)
  ) u_outputs (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({corrected_d, fatal_q || fatal_i, pairs_q | faulty_pairs_i}),
      .q_o   ({corrected_q, fatal_q, pairs_q}),
      .err_o (own_copy_err[4])
  );

  assign fault_corrected_o = corrected_q;
  assign fault_fatal_o = fatal_q;
  assign fault_pairs_o = pairs_q;

  `COR_ASSERT(a_fatal_sticky, fatal_q |=> fatal_q)
  `COR_ASSERT(a_pairs_sticky, 1'b1 |=> (pairs_q & $past(pairs_q)) == $past(pairs_q))
  `COR_ASSERT(a_bus_error_recorded,
              bus_record |=> last_q.cause == SYN_BUS_WRITE && last_pc_q == $past(bus_addr))
  `COR_ASSERT(a_first_kept, first_q.valid && !clear_syndromes_q |=> $stable(first_q))
  `COR_ASSERT_KNOWN(a_outputs_known, {fault_corrected_o, fault_fatal_o, fault_pairs_o})

endmodule
