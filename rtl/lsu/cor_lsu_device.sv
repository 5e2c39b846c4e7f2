// Device port of the load-store unit

module cor_lsu_device
  import cor_pkg::*;
  import cor_lsu_pkg::*;
#(
    parameter int unsigned NUM_MEM   = 2,
    parameter int unsigned NUM_SLOTS = 8
) (
    input logic clk_i,
    // Assertions use the reset in their disable clause, which the linter counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // EX1 requests of both sides, slot addresses and group flags
    input mem_req_t [NUM_MEM-1:0] ex1_req_i,
    input mem_req_t [NUM_MEM-1:0] ex1_shadow_req_i,
    input word_t    [NUM_MEM-1:0] ex1_pc_i,
    input logic                   ex1_ecc_i,
    input logic                   ex1_leave_i,
    input logic                   hold_ex2_i,
    input logic                   kill_ex2_i,
    input logic                   machine_i,
    input logic                   step_i,

    // State of the group in EX2 and of everything older
    input logic [MAX_SLOTS-1:0] ex2_exc_slots_i,
    input logic                 older_clear_i,
    input logic                 entry_wait_i,

    // Device store at the head of the store buffer
    input  logic      sb_empty_i,
    input  logic      head_valid_i,
    input  cw32_t     head_addr_i,
    input  cw32_t     head_data_i,
    input  mem_size_e head_size_i,
    input  logic      head_machine_i,
    output logic      head_pop_o,

    // Commit and trap
    // Only the bundle PC and the load flags of the record are read
    /* verilator lint_off UNUSEDSIGNAL */
    input commit_t commit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    trap_i,

    // EX2 results of both sides
    output logic     [NUM_MEM-1:0] ex2_device_o,
    output logic     [NUM_MEM-1:0] ex2_shadow_device_o,
    output mem_rsp_t [NUM_MEM-1:0] ex2_rsp_o,
    output mem_rsp_t [NUM_MEM-1:0] ex2_shadow_rsp_o,
    output logic                   stall_o,
    output logic     [NUM_MEM-1:0] ex2_cut_o,
    output logic                   bus_wait_o,

    // Reports
    output logic  hold_irq_o,
    output logic  write_err_o,
    output word_t write_err_addr_o,
    output logic  lost_o,

    // Device load toward the AXI master
    output logic      ld_valid_o,
    output word_t     ld_addr_o,
    output mem_size_e ld_size_o,
    output logic      ld_machine_o,
    input  logic      ld_ready_i,
    input  logic      ld_done_i,
    input  cw32_t     ld_data_i,
    input  logic      ld_err_i,

    // Device store toward the AXI master
    output logic      st_valid_o,
    output word_t     st_addr_o,
    output word_t     st_data_o,
    output mem_size_e st_size_o,
    output logic      st_machine_o,
    input  logic      st_ready_i,
    input  logic      st_done_i,
    input  logic      st_err_i
);

  `include "cor_assert.svh"

  localparam int unsigned OFFSET_W = $clog2(4 * NUM_SLOTS);
  localparam int unsigned DTCM_WORD_W = cor_secded_pkg::DTCM_ADDR_W;
  localparam int unsigned DEBT_W = 8;

  // EX2 register, one copy per side
  logic [NUM_MEM-1:0] main_valid_q;
  logic [NUM_MEM-1:0] shadow_valid_q;
  logic [NUM_MEM-1:0] main_device_q;
  logic [NUM_MEM-1:0] shadow_device_q;
  mem_req_t [NUM_MEM-1:0] main_q;
  mem_req_t [NUM_MEM-1:0] shadow_q;
  word_t [NUM_MEM-1:0] pc_q;
  logic ecc_q;

  // Held response and its tag
  logic issued;
  logic held;
  logic held_err;
  logic [2:0] state_d;
  logic state_en;
  cw64_t tag_cw_q;
  word_t tag_pc;
  word_t tag_addr;
  logic [XLEN-1:2] tag_fixed_pc;
  logic tag_fix;
  logic tag_lost;
  cw32_t held_cw_q;
  cor_secded_pkg::secded64_res_t tag_res;

  // Per port decisions
  logic [NUM_MEM-1:0] dev_load;
  logic [NUM_MEM-1:0] agree;
  logic [NUM_MEM-1:0] defer;
  logic [NUM_MEM-1:0] hit;
  logic [NUM_MEM-1:0] want;
  logic issue_clear;
  logic yield;
  logic ld_take;
  logic drop;
  word_t issue_addr;
  mem_size_e issue_size;
  word_t issue_pc;

  // Device store
  logic st_out;
  logic [DEBT_W-1:0] debt;
  logic [DEBT_W-1:0] debt_d;
  logic st_take;
  logic head_bad;
  cw32_t out_addr_q;
  // Only the corrected data and the fatal flags are read
  /* verilator lint_off UNUSEDSIGNAL */
  cor_secded_pkg::secded32_res_t head_addr_res;
  cor_secded_pkg::secded32_res_t head_data_res;
  cor_secded_pkg::secded32_res_t out_addr_res;
  /* verilator lint_on UNUSEDSIGNAL */

  // EX2 register

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q   <= '0;
      shadow_valid_q <= '0;
    end else if (kill_ex2_i) begin
      main_valid_q   <= '0;
      shadow_valid_q <= '0;
    end else if (!hold_ex2_i) begin
      for (int unsigned m = 0; m < NUM_MEM; m++) begin
        main_valid_q[m]   <= ex1_leave_i && ex1_req_i[m].valid;
        shadow_valid_q[m] <= ex1_leave_i && ex1_shadow_req_i[m].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!hold_ex2_i) begin
      ecc_q <= ex1_ecc_i;
      for (int unsigned m = 0; m < NUM_MEM; m++) begin
        main_q[m] <= ex1_req_i[m];
        shadow_q[m] <= ex1_shadow_req_i[m];
        pc_q[m] <= ex1_pc_i[m];
        main_device_q[m] <= addr_region(ex1_req_i[m].addr) == REGION_DEVICE;
        shadow_device_q[m] <= addr_region(ex1_shadow_req_i[m].addr) == REGION_DEVICE;
      end
    end
  end

  // Check the held tag
  // A single flip is corrected in place while the load waits a cycle, so a flipped tag never
  // sends the same load to the bus twice. A double error drops the held response.
  assign tag_res = cor_secded_pkg::secded72_check(tag_cw_q);
  assign tag_pc = tag_cw_q[2*XLEN-1:XLEN];
  assign tag_addr = tag_cw_q[XLEN-1:0];
  assign tag_fixed_pc = tag_res.data[2*XLEN-1:XLEN+2];
  assign tag_fix = (issued || held) && tag_res.err && !tag_res.fatal;
  assign tag_lost = held && tag_res.fatal;

  // Classify the EX2 loads
  // Only the oldest uncommitted group may take the held response, because that group is the
  // load's own replay. The next pass of the same load reaches EX2 while the pass that read the
  // bus is still in CK or WB, and it must read the bus again once that pass has committed.
  always_comb begin
    for (int unsigned m = 0; m < NUM_MEM; m++) begin
      dev_load[m] = main_valid_q[m] && main_device_q[m] && main_q[m].load;
      agree[m] = !shadow_valid_q[m] || (shadow_q[m].addr == main_q[m].addr
                                         && shadow_q[m].size == main_q[m].size
                                         && shadow_q[m].load == main_q[m].load);
      hit[m] = held && older_clear_i && !tag_res.err && tag_pc == pc_q[m]
            && tag_addr == main_q[m].addr && agree[m];
    end
  end

  // Give way to an interrupt or halt that waits at the oldest group's bundle boundary
  // The load leaves with the retry cause and the entry takes its group's place in WB. The load
  // issues when the bundle runs again. A load already on the bus, or with its response held,
  // holds the entry off instead, so it never yields.
  assign yield = entry_wait_i && older_clear_i && !issued && !held;

  // Defer a load that cannot issue in this pass
  // An older memory access of the same group must commit first, and a group with an operand ECC
  // flag, an older exception or a shadow address that disagrees is withheld or trapped in WB.
  // The load then leaves with an internal cause, the gate commits the slots before it and
  // fetches again from its slot.
  always_comb begin
    for (int unsigned m = 0; m < NUM_MEM; m++) begin
      logic older_access;
      logic older_exc;
      older_access = 1'b0;
      for (int unsigned other = 0; other < NUM_MEM; other++) begin
        if (other != m && main_valid_q[other] && (main_q[other].load || main_q[other].store)
            && main_q[other].slot < main_q[m].slot) begin
          older_access = 1'b1;
        end
      end
      older_exc = 1'b0;
      for (int unsigned s = 0; s < MAX_SLOTS; s++) begin
        if (ex2_exc_slots_i[s] && slot_t'(s) < main_q[m].slot) begin
          older_exc = 1'b1;
        end
      end
      defer[m] = dev_load[m] && !hit[m] && !tag_fix
              && (older_access || older_exc || ecc_q || !agree[m] || yield);
      want[m] = dev_load[m] && !defer[m] && !hit[m] && !tag_fix;
    end
  end

  // Issue the oldest group's load once every older store has left the buffer and been answered
  assign issue_clear = older_clear_i && sb_empty_i && !st_out && debt == '0;

  always_comb begin
    issue_addr = '0;
    issue_size = SIZE_W;
    issue_pc   = '0;
    for (int m = NUM_MEM - 1; m >= 0; m--) begin
      if (want[m]) begin
        issue_addr = main_q[m].addr;
        issue_size = main_q[m].size;
        issue_pc   = pc_q[m];
      end
    end
  end

  assign ld_valid_o   = (|want) && !issued && issue_clear && !kill_ex2_i;
  assign ld_addr_o    = issue_addr;
  assign ld_size_o    = issue_size;
  assign ld_machine_o = machine_i;
  assign ld_take      = ld_valid_o && ld_ready_i;

  // Drop the held response when its slot commits or a trap is taken
  always_comb begin
    drop = trap_i || tag_lost;
    if (commit_i.valid
        && commit_i.bundle_pc[XLEN-1:OFFSET_W] == tag_fixed_pc[XLEN-1:OFFSET_W]
        && commit_i.slot[tag_fixed_pc[OFFSET_W-1:2]].valid
        && commit_i.slot[tag_fixed_pc[OFFSET_W-1:2]].ld_en) begin
      drop = 1'b1;
    end
  end

  // Keep the issue state in three copies
  always_comb begin
    state_d  = {issued, held, held_err};
    state_en = 1'b0;
    if (ld_take) begin
      state_d  = 3'b100;
      state_en = 1'b1;
    end else if (issued && ld_done_i) begin
      state_d  = {1'b0, 1'b1, ld_err_i};
      state_en = 1'b1;
    end else if (held && drop) begin
      state_d  = 3'b000;
      state_en = 1'b1;
    end
  end

  cor_tmr_hold #(
      .WIDTH(3)
  ) u_state (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (state_en),
      .d_i   (state_d),
      .q_o   ({issued, held, held_err})
  );

  // Correct the held word in place
  // A replay reuses the held word, so a flip in it would otherwise withhold every replay until
  // the replay limit is reached.
  cor_secded_pkg::secded32_res_t held_res;
  assign held_res = cor_secded_pkg::secded39_check(held_cw_q);

  always_ff @(posedge clk_i) begin
    if (ld_take) begin
      tag_cw_q <= cor_secded_pkg::secded72_encode({issue_pc, issue_addr});
    end else if (tag_fix) begin
      tag_cw_q <= cor_secded_pkg::secded72_encode(tag_res.data);
    end
    if (issued && ld_done_i) begin
      held_cw_q <= ld_data_i;
    end else if (held && held_res.err && !held_res.fatal) begin
      held_cw_q <= cor_secded_pkg::secded39_encode(held_res.data);
    end
  end

  assign hold_irq_o = issued || held;

  // Hand the held word to both sides with each side's address folded in, as a bank word
  always_comb begin
    for (int unsigned m = 0; m < NUM_MEM; m++) begin
      ex2_rsp_o[m] = '0;
      ex2_shadow_rsp_o[m] = '0;
      ex2_rsp_o[m].exc_cause = EXC_LOAD_ACCESS;
      ex2_shadow_rsp_o[m].exc_cause = EXC_LOAD_ACCESS;
      if (defer[m]) begin
        ex2_rsp_o[m].valid = 1'b1;
        ex2_rsp_o[m].bank_cw = cor_secded_pkg::dtcm_encode('0, main_q[m].addr[DTCM_WORD_W+1:2]);
        ex2_rsp_o[m].exc_valid = 1'b1;
        ex2_rsp_o[m].exc_cause = EXC_DEVICE_RETRY;
        ex2_shadow_rsp_o[m].valid = 1'b1;
        ex2_shadow_rsp_o[m].bank_cw =
            cor_secded_pkg::dtcm_encode('0, shadow_q[m].addr[DTCM_WORD_W+1:2]);
        ex2_shadow_rsp_o[m].exc_valid = 1'b1;
        ex2_shadow_rsp_o[m].exc_cause = EXC_DEVICE_RETRY;
      end else if (hit[m]) begin
        ex2_rsp_o[m].valid = 1'b1;
        ex2_rsp_o[m].word = held_cw_q[XLEN-1:0];
        ex2_rsp_o[m].bank_cw = {
          held_cw_q[CW32_W-1:XLEN] ^ cor_secded_pkg::dtcm_addr_parity(
            main_q[m].addr[DTCM_WORD_W+1:2]
          ),
          held_cw_q[XLEN-1:0]
        };
        ex2_rsp_o[m].exc_valid = held_err;
        ex2_shadow_rsp_o[m].valid = 1'b1;
        ex2_shadow_rsp_o[m].word = held_cw_q[XLEN-1:0];
        ex2_shadow_rsp_o[m].bank_cw = {
          held_cw_q[CW32_W-1:XLEN] ^ cor_secded_pkg::dtcm_addr_parity(
            shadow_q[m].addr[DTCM_WORD_W+1:2]
          ),
          held_cw_q[XLEN-1:0]
        };
        ex2_shadow_rsp_o[m].exc_valid = held_err;
      end
    end
  end

  // Flag a load that ends its group's pass at its slot, so the divides behind it are not awaited
  // A group with an ECC flag or a disagreeing shadow address is withheld and replayed instead,
  // and its divides must run to keep their results for the replay.
  always_comb begin
    for (int unsigned m = 0; m < NUM_MEM; m++) begin
      ex2_cut_o[m] = dev_load[m] && !ecc_q && agree[m]
                     && ((defer[m] && yield) || (hit[m] && held_err));
    end
  end

  assign ex2_device_o = main_valid_q & main_device_q;
  assign ex2_shadow_device_o = shadow_valid_q & shadow_device_q;
  assign stall_o = |(dev_load & ~defer & ~hit);

  // Flag an access that waits on the bus, whose answer has no time bound, or a write response
  // still owed in steps
  assign bus_wait_o = ld_valid_o || issued || st_valid_o || st_out || debt != '0;

  // Device stores

  // Check the head of the store buffer, a corrected word goes out clean
  assign head_addr_res = cor_secded_pkg::secded39_check(head_addr_i);
  assign head_data_res = cor_secded_pkg::secded39_check(head_data_i);
  assign head_bad = head_addr_res.fatal || head_data_res.fatal;

  // Hand the head to the master as a posted write, one at a time and only in a step
  assign st_valid_o = head_valid_i && step_i && !st_out && debt == '0 && !head_bad;
  assign st_addr_o = head_addr_res.data;
  assign st_data_o = head_data_res.data;
  assign st_size_o = head_size_i;
  assign st_machine_o = head_machine_i;
  assign st_take = st_valid_o && st_ready_i;

  // Drop an uncorrectable head without a bus access, since its address or data cannot be trusted
  assign lost_o = head_valid_i && head_bad;
  assign head_pop_o = st_take || lost_o;

  cor_tmr_hold #(
      .WIDTH(1)
  ) u_st_out (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (st_take || st_done_i),
      .d_i   (st_take),
      .q_o   (st_out)
  );

  // Count the steps skipped while a device store is on the bus
  // Its write response takes effect only after as many further steps, because the bus answers in
  // real cycles and would otherwise absorb the split cycles of mandatory mode. Off mode skips no
  // step and never waits here. A saturated count only shortens the wait.
  always_comb begin
    debt_d = debt;
    if (st_out && !step_i && debt != '1) begin
      debt_d = debt + 1'b1;
    end else if (!st_out && step_i && debt != '0) begin
      debt_d = debt - 1'b1;
    end
  end

  cor_tmr_hold #(
      .WIDTH(DEBT_W)
  ) u_debt (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (debt_d),
      .q_o   (debt)
  );

  // Keep the address of the store on the bus as a codeword for its error record
  always_ff @(posedge clk_i) begin
    if (st_take) begin
      out_addr_q <= head_addr_i;
    end
  end

  assign out_addr_res = cor_secded_pkg::secded39_check(out_addr_q);
  assign write_err_addr_o = out_addr_res.data;
  assign write_err_o = st_out && st_done_i && st_err_i;

  // Checks
  `COR_ASSERT(one_load_wants_bus, $onehot0(want))
  `COR_ASSERT(response_only_when_issued, ld_done_i |-> issued)
  `COR_ASSERT(store_done_only_when_out, st_done_i |-> st_out)
  `COR_ASSERT(no_issue_behind_stores, ld_valid_o |-> sb_empty_i && !st_out)
  `COR_ASSERT(no_issue_when_disagreeing, ld_valid_o |-> (want & ~agree) == '0)
  `COR_ASSERT(no_issue_with_tag_error, ld_valid_o |-> !tag_fix)
  `COR_ASSERT(no_issue_while_entry_waits, ld_valid_o && entry_wait_i |-> held)
  `COR_ASSERT(held_until_commit, held && !drop && !ld_take |=> held)
  `COR_ASSERT(one_store_on_bus, st_valid_o |-> !st_out)
  `COR_ASSERT(no_store_in_skipped_step, st_take |-> step_i)
  `COR_ASSERT(store_head_clean, head_pop_o && !lost_o |-> !head_addr_res.err)
  `COR_ASSERT_KNOWN(load_valid_known, ld_valid_o)
  `COR_ASSERT_KNOWN(store_valid_known, st_valid_o)
  `COR_ASSERT_KNOWN(stall_known, stall_o)
  `COR_ASSERT_KNOWN(cut_known, ex2_cut_o)

  for (genvar m = 0; m < NUM_MEM; m++) begin : g_cut_check
    `COR_ASSERT(cut_has_exception, ex2_cut_o[m] |-> ex2_rsp_o[m].exc_valid)
  end

endmodule
