// Execution lane

`include "cor_assert.svh"

module cor_lane
  import cor_pkg::*;
  import cor_ex_pkg::*;
#(
    parameter int unsigned LANE = 0,
    parameter bit HAS_MAC = 1'b1,
    parameter bit HAS_MEM_PATH = 1'b1,
    parameter int unsigned NUM_SLOTS = 8,
    parameter int unsigned NUM_PAIRS = 4,
    // Loads and stores never reach the ITCM, so only the DTCM size is used.
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned ITCM_BYTES = 128 * 1024,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned DTCM_BYTES = 256 * 1024
) (
    input logic clk_i,
    // Assertions use the reset in their disable clause, which the linter counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // EX1 group, whose prediction and fetch flags are the core's concern
    /* verilator lint_off UNUSEDSIGNAL */
    input lane_rec_t ex1_rec_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input word_t     ex1_a_i,
    input word_t     ex1_b_i,
    input dword_t    ex1_acc_i,
    input logic      ex1_ecc_err_i,
    input logic      ex1_gpr_fatal_i,
    input logic      ex1_acc_fatal_i,
    input br_pre_t   ex1_br_i,

    // Hold and kill
    input logic hold_ex1_i,
    input logic kill_ex1_i,
    input logic hold_ex2_i,
    input logic kill_ex2_i,
    input logic hold_ck_i,
    input logic kill_ck_i,

    // EX1 results
    output logic     br_valid_o,
    output logic     br_taken_o,
    output word_t    br_target_o,
    output logic     br_agrees_o,
    output mem_req_t mem_req_o,

    // CSR read in EX1
    output logic  [CSR_W-1:0] csr_raddr_o,
    output logic              csr_rd_o,
    output logic              csr_will_write_o,
    input  word_t             csr_rdata_i,
    input  logic              csr_illegal_i,

    // Memory protection of the data address
    input logic mpu_deny_i,

    // Divider
    input  logic                   div_block_i,
    input  logic                   withhold_i,
    input  cor_secded_pkg::chk32_t div_a_check_i,
    input  cor_secded_pkg::chk32_t div_b_check_i,
    input  div_peer_t              div_peer_i,
    output div_peer_t              div_peer_o,
    input  logic                   div_discard_i,
    input  logic                   div_entry_i,
    output logic                   div_ex2_o,
    output logic                   div_wait_o,
    output logic                   div_exc_o,
    output logic                   ex1_exc_o,
    input  logic                   div_skip_i,
    input  logic                   div_cut_i,

    // EX2
    input  mem_rsp_t mem_rsp_i,
    input  logic     mem_wait_i,
    output dword_t   ex2_acc_base_o,
    output logic     ex2_acc_re_o,
    output acc_t     ex2_acc_o,
    input  dword_t   ex2_acc_i,
    output fwd_t     ex2_fwd_o,
    output acc_fwd_t ex2_acc_fwd_o,
    output logic     ex2_rd_last_o,
    output logic     ex2_acc_last_o,

    // CK
    output ck_rec_t  ck_rec_o,
    output fwd_t     ck_fwd_o,
    output acc_fwd_t ck_acc_fwd_o,
    output logic     ck_rd_last_o,
    output logic     ck_acc_last_o
);

  // Operation classes
  function automatic logic in_range(op_e op, op_e first, op_e last);
    return (op >= first) && (op <= last);
  endfunction

  // Register numbers other than rs1 and the decode class are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  dec_t            dec;
  /* verilator lint_on UNUSEDSIGNAL */
  op_e             op;
  logic            work;
  word_t           slot_pc;
  word_t           b_value;
  logic            is_alu;
  logic            is_dsp;
  logic            is_branch;
  logic            is_link;
  logic            is_load;
  logic            is_store;
  logic            is_mac;
  logic            is_div;
  logic            is_csr;
  logic            unit_missing;

  // EX1 units
  word_t           alu_result;
  word_t           dsp_result;
  logic            branch_taken;
  word_t           branch_target;
  word_t           branch_link;
  logic            branch_misaligned;
  logic            branch_agrees;
  logic            div_valid;
  logic            div_leave;
  logic            div_block;

  localparam bit SplitIssue = NUM_SLOTS > NUM_PAIRS;

  // Address generation
  word_t           mem_addr;
  mem_size_e       mem_size;
  logic            mem_sign_ext;
  logic            mem_misaligned;
  logic            mem_in_dtcm;
  logic            mem_in_window;
  logic            mem_in_device;
  word_t           st_data;
  logic      [3:0] st_strb;

  // CSR update
  word_t           csr_source;
  logic            csr_writes;
  word_t           csr_wdata;

  // EX1 outcome
  logic            ex1_exc_valid;
  exc_e            ex1_exc_cause;
  word_t           ex1_exc_tval;
  word_t           ex1_result;
  logic            ex1_advance;
  lane_ex2_t       ex2_d;
  lane_ex2_t       ex2_q;
  logic            ex2_valid_q;
  logic            ex2_rd_last_q;
  logic            ex2_acc_last_q;
  logic            ck_rd_last_q;
  logic            ck_acc_last_q;
  dword_t          ex2_acc_base_q;
  logic            ecc_fatal;

  // EX2 outcome
  logic            ex2_work;
  logic            ex2_div;
  word_t           div_result;
  word_t           mac_result;
  dword_t          mac_acc_result;

  assign dec = ex1_rec_i.dec;
  assign op = dec.op;
  assign work = ex1_rec_i.valid && (ex1_rec_i.role != ROLE_IDLE);
  assign slot_pc = ex1_rec_i.grp.bundle_pc + {{(XLEN - SLOT_W - 2) {1'b0}}, ex1_rec_i.slot, 2'b00};
  assign b_value = dec.b_imm ? dec.imm : ex1_b_i;
  assign ecc_fatal = ex1_gpr_fatal_i || ex1_acc_fatal_i;

  // Classify the operation
  assign is_alu = in_range(op, OP_ADD, OP_AUIPC);
  assign is_dsp = in_range(op, OP_SADD, OP_MOV);
  assign is_branch = in_range(op, OP_BEQ, OP_JALR);
  assign is_link = (op == OP_JAL) || (op == OP_JALR);
  assign is_load = in_range(op, OP_LB, OP_LHU);
  assign is_store = in_range(op, OP_SB, OP_SW);
  assign is_mac = in_range(op, OP_MUL, OP_ACCCLR);
  assign is_div = in_range(op, OP_DIV, OP_REMU);
  assign is_csr = in_range(op, OP_CSRRW, OP_CSRRC);
  assign unit_missing = (!HAS_MAC && (is_mac || is_div)) ||
      (!HAS_MEM_PATH && (is_load || is_store));

  cor_alu u_alu (
      .op_i    (op),
      .a_i     (ex1_a_i),
      .b_i     (b_value),
      .pc_i    (slot_pc),
      .result_o(alu_result)
  );

  cor_dsp_alu u_dsp_alu (
      .op_i    (op),
      .a_i     (ex1_a_i),
      .b_i     (b_value),
      .result_o(dsp_result)
  );

  cor_branch u_branch (
      .op_i        (op),
      .a_i         (ex1_a_i),
      .b_i         (ex1_b_i),
      .imm_i       (dec.imm),
      .pc_i        (slot_pc),
      .pre_i       (ex1_br_i),
      .taken_o     (branch_taken),
      .target_o    (branch_target),
      .link_o      (branch_link),
      .misaligned_o(branch_misaligned),
      .agrees_o    (branch_agrees)
  );

  // Generate the address and check it
  /* verilator lint_off UNUSEDSIGNAL */
  logic mem_carry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign {mem_carry, mem_addr} = prefix_add(ex1_a_i, dec.imm, 1'b0);

  always_comb begin
    unique case (op)
      OP_LB, OP_LBU, OP_SB: mem_size = SIZE_B;
      OP_LH, OP_LHU, OP_SH: mem_size = SIZE_H;
      default:              mem_size = SIZE_W;
    endcase
  end

  assign mem_sign_ext = (op == OP_LB) || (op == OP_LH);
  assign mem_misaligned = ((mem_size == SIZE_H) && mem_addr[0]) ||
      ((mem_size == SIZE_W) && (mem_addr[1:0] != 2'b00));
  assign mem_in_dtcm = (addr_region(
      mem_addr
  ) == REGION_DTCM) && (XLEN'(mem_addr[TCM_APERTURE_BITS-1:0]) < XLEN'(DTCM_BYTES));

  assign mem_in_device = addr_region(mem_addr) == REGION_DEVICE;

  // Only aligned words reach the local register window
  assign mem_in_window = addr_region(
      mem_addr
  ) == REGION_LRW && mem_addr[LRW_APERTURE_BITS-1:REG_ADDR_W] == '0 && mem_size == SIZE_W;

  // Place store data on its byte lanes
  always_comb begin
    unique case (mem_size)
      SIZE_B:  st_data = XLEN'(ex1_b_i[7:0]) << {mem_addr[1:0], 3'b000};
      SIZE_H:  st_data = XLEN'(ex1_b_i[15:0]) << {mem_addr[1], 4'b0000};
      default: st_data = ex1_b_i;
    endcase
  end

  assign st_strb = size_strb(mem_size, mem_addr[1:0]);

  // Compute the CSR write
  assign csr_source = dec.csr_imm ? XLEN'(dec.imm[4:0]) : ex1_a_i;
  assign csr_writes = (op == OP_CSRRW) || (dec.csr_imm ? (dec.imm[4:0] != '0) : (dec.rs1 != '0));

  always_comb begin
    unique case (op)
      OP_CSRRS: csr_wdata = csr_rdata_i | csr_source;
      OP_CSRRC: csr_wdata = csr_rdata_i & ~csr_source;
      default:  csr_wdata = csr_source;
    endcase
  end

  assign csr_raddr_o = dec.csr;
  assign csr_rd_o = work && is_csr && !ex1_rec_i.exc_valid && !kill_ex1_i;
  assign csr_will_write_o = is_csr && csr_writes;

  // Raise EX1 exceptions in priority order
  always_comb begin
    ex1_exc_valid = work;
    ex1_exc_cause = EXC_ILLEGAL;
    ex1_exc_tval  = ex1_rec_i.exc_tval;
    if (ex1_rec_i.exc_valid) begin
      ex1_exc_cause = ex1_rec_i.exc_cause;
    end else if (unit_missing) begin
      ex1_exc_cause = EXC_ILLEGAL;
    end else if (ecc_fatal) begin
      // Name the files in the value, which the commit gate replaces by zero
      ex1_exc_cause = EXC_MACHINE_CHECK;
      ex1_exc_tval  = word_t'({ex1_acc_fatal_i, ex1_gpr_fatal_i});
    end else if (is_csr && csr_illegal_i) begin
      ex1_exc_cause = EXC_ILLEGAL;
    end else if (is_branch && branch_misaligned) begin
      ex1_exc_cause = EXC_INSTR_MISALIGNED;
      ex1_exc_tval  = branch_target;
    end else if ((is_load || is_store) && mem_misaligned) begin
      ex1_exc_cause = is_load ? EXC_LOAD_MISALIGNED : EXC_STORE_MISALIGNED;
      ex1_exc_tval  = mem_addr;
    end else if ((is_load || is_store) && ((!mem_in_dtcm && !mem_in_window && !mem_in_device)
                                           || mpu_deny_i)) begin
      ex1_exc_cause = is_load ? EXC_LOAD_ACCESS : EXC_STORE_ACCESS;
      ex1_exc_tval  = mem_addr;
    end else begin
      ex1_exc_valid = 1'b0;
    end
    if (!ex1_exc_valid) begin
      ex1_exc_cause = EXC_ILLEGAL;
      ex1_exc_tval  = '0;
    end
  end

  // Send the memory request
  always_comb begin
    mem_req_o = '0;
    if (HAS_MEM_PATH) begin
      mem_req_o.valid    = work && (is_load || is_store) && !ex1_exc_valid;
      mem_req_o.load     = is_load;
      mem_req_o.store    = is_store;
      mem_req_o.size     = mem_size;
      mem_req_o.sign_ext = mem_sign_ext;
      mem_req_o.addr     = mem_addr;
      mem_req_o.st_data  = st_data;
      mem_req_o.slot     = ex1_rec_i.slot;
    end
  end

  // Report the branch
  assign br_valid_o = work && is_branch && !ex1_rec_i.exc_valid;
  assign br_taken_o = branch_taken;
  assign br_target_o = branch_target;
  assign br_agrees_o = branch_agrees;

  // Run the divider
  // A divide starts in EX1 and its group waits for the quotient in EX2. The second group of a
  // split bundle takes the second engine, so it can start while the first group waits.
  assign div_valid = work && is_div && !ex1_rec_i.exc_valid && !ecc_fatal;
  assign div_leave = ex1_rec_i.valid && !hold_ex1_i && !kill_ex1_i;

  // Hold back a divide while EX2 is held
  // In mandatory mode a split bundle's second group waits in EX1 behind its first group, so the
  // next bundle's divide cannot start until EX2 moves. Off mode must not start it any earlier.
  // Without split issue (dedicated scheme) the divide starts at once.
  assign div_block = !ex1_rec_i.grp.second
                     && (div_block_i || (SplitIssue && hold_ex2_i));

  if (HAS_MAC) begin : gen_div
    cor_div_unit u_div (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .hold_ex1_i   (hold_ex1_i),
        .rr_a_check_i (div_a_check_i),
        .rr_b_check_i (div_b_check_i),
        .ex1_div_i    (div_valid),
        .ex1_op_i     (op),
        .ex1_a_i      (ex1_a_i),
        .ex1_b_i      (ex1_b_i),
        .ex1_ecc_err_i(ex1_ecc_err_i),
        .ex1_where_i  (slot_pc),
        .ex1_second_i (ex1_rec_i.grp.second),
        .ex1_checked_i(ex1_rec_i.checked),
        .ex1_block_i  (div_block),
        .ex1_leave_i  (div_leave),
        .kill_ex1_i   (kill_ex1_i),
        .hold_ex2_i   (hold_ex2_i),
        .kill_ex2_i   (kill_ex2_i),
        .ex2_skip_i   (div_skip_i),
        .ex2_cut_i    (div_cut_i),
        .ex2_div_o    (ex2_div),
        .ex2_wait_o   (div_wait_o),
        .ex2_result_o (div_result),
        .peer_i       (div_peer_i),
        .peer_o       (div_peer_o),
        .withhold_i   (withhold_i),
        .entry_i      (div_entry_i),
        .discard_i    (div_discard_i)
    );

    `COR_ASSERT(a_lane_divide_leaves_with_engine, div_valid && div_leave |=> ex2_div)
  end else begin : gen_no_div
    // Unused without a divider
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_div;
    assign unused_div = div_valid ^ div_leave ^ div_block ^ withhold_i ^ (^div_peer_i)
                        ^ (^div_a_check_i) ^ (^div_b_check_i) ^ div_discard_i ^ ex2_work
                        ^ div_skip_i ^ div_cut_i ^ div_entry_i;
    /* verilator lint_on UNUSEDSIGNAL */
    assign ex2_div = 1'b0;
    assign div_peer_o = '0;
    assign div_wait_o = 1'b0;
    assign div_result = '0;
  end

  assign div_ex2_o = ex2_div;
  assign div_exc_o = ex2_work && ex2_q.exc_valid;
  assign ex1_exc_o = work && ex1_exc_valid;

  // Select the EX1 result
  always_comb begin
    if (is_alu) begin
      ex1_result = alu_result;
    end else if (is_dsp) begin
      ex1_result = dsp_result;
    end else if (is_link) begin
      ex1_result = branch_link;
    end else if (is_csr) begin
      ex1_result = csr_rdata_i;
    end else begin
      ex1_result = '0;
    end
  end

  // Build the EX2 register input
  always_comb begin
    ex2_d          = '0;
    ex2_d.role     = ex1_rec_i.role;
    ex2_d.slot     = ex1_rec_i.slot;
    ex2_d.checked  = ex1_rec_i.checked;
    ex2_d.grp      = ex1_rec_i.grp;
    ex2_d.op       = op;
    ex2_d.result   = ex1_result;
    ex2_d.ready    = !(is_load || is_mac || is_div);
    ex2_d.rd       = dec.rd;
    ex2_d.rd_we    = work && dec.rd_we;
    ex2_d.acc      = dec.acc;
    ex2_d.acc_re   = work && dec.acc_re;
    ex2_d.acc_we   = work && dec.acc_we;
    ex2_d.ld_en    = work && is_load;
    ex2_d.st_en    = work && is_store;
    ex2_d.sign_ext = mem_sign_ext;
    if (is_load || is_store) begin
      ex2_d.mem_addr = mem_addr;
      ex2_d.mem_size = mem_size;
    end
    if (is_store) begin
      ex2_d.st_data = st_data;
      ex2_d.st_strb = st_strb;
    end
    ex2_d.br_taken  = work && is_branch && branch_taken;
    ex2_d.br_target = (is_branch && branch_taken) ? branch_target : '0;
    ex2_d.csr_we    = work && is_csr && csr_writes;
    if (is_csr) begin
      ex2_d.csr       = dec.csr;
      ex2_d.csr_wdata = csr_wdata;
    end

    // Pass a loop setup's count to WB as a CSR write
    if (op == OP_LPSETUP) begin
      ex2_d.csr_we    = work;
      ex2_d.csr       = dec.csr;
      ex2_d.csr_wdata = ex1_a_i;
    end
    ex2_d.exc_valid = ex1_exc_valid;
    ex2_d.exc_cause = ex1_exc_cause;
    ex2_d.exc_tval  = ex1_exc_tval;
    ex2_d.ecc_err   = work && ex1_ecc_err_i;
    ex2_d.ecc_fatal = work && ecc_fatal;
  end

  // EX2 register
  assign ex1_advance = ex1_rec_i.valid && !hold_ex1_i && !kill_ex1_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex2_valid_q <= 1'b0;
    end else if (kill_ex2_i) begin
      ex2_valid_q <= 1'b0;
    end else if (!hold_ex2_i) begin
      ex2_valid_q <= ex1_advance;
    end
  end

  // Load the EX2 record only with a group, a killed one too, so the kill clears the valid bit
  // alone
  always_ff @(posedge clk_i) begin
    if (!hold_ex2_i && ex1_rec_i.valid) begin
      ex2_q <= ex2_d;
      ex2_rd_last_q <= ex1_rec_i.rd_last;
      ex2_acc_last_q <= ex1_rec_i.acc_last;
    end
  end

  // Describe the EX2 writers to the operand selects of RR
  always_comb begin
    ex2_acc_fwd_o         = '0;
    ex2_acc_fwd_o.valid   = ex2_valid_q;
    ex2_acc_fwd_o.role    = ex2_q.role;
    ex2_acc_fwd_o.slot    = ex2_q.slot;
    ex2_acc_fwd_o.checked = ex2_q.checked;
    ex2_acc_fwd_o.acc     = ex2_q.acc;
    ex2_acc_fwd_o.acc_we  = ex2_q.acc_we;
  end

  assign ex2_rd_last_o  = ex2_rd_last_q;
  assign ex2_acc_last_o = ex2_acc_last_q;

  // Carry the marks to CK beside the payload
  always_ff @(posedge clk_i) begin
    if (!hold_ck_i) begin
      ck_rd_last_q  <= ex2_rd_last_q;
      ck_acc_last_q <= ex2_acc_last_q;
    end
  end

  assign ck_rd_last_o  = ck_rd_last_q;
  assign ck_acc_last_o = ck_acc_last_q;

  // Carry the accumulator operand
  // While EX2 is held the carried value is refreshed from the bypassed operand. A writer that
  // leaves WB in the meantime would otherwise be lost, because the EX2 bypass sees only CK and WB.
  always_ff @(posedge clk_i) begin
    if (!hold_ex2_i) begin
      ex2_acc_base_q <= ex1_acc_i;
    end else if (hold_ex2_i && ex2_valid_q) begin
      ex2_acc_base_q <= ex2_acc_i;
    end
  end

  assign ex2_acc_base_o = ex2_acc_base_q;
  assign ex2_acc_re_o = ex2_valid_q && ex2_q.acc_re;
  assign ex2_acc_o = ex2_q.acc;

  // Multiply-accumulate unit
  if (HAS_MAC) begin : gen_mac
    cor_mac u_mac (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .load_i          (!hold_ex2_i),
        .ex1_op_i        (op),
        .ex1_a_i         (ex1_a_i),
        .ex1_b_i         (b_value),
        .ex2_valid_i     (ex2_valid_q),
        .ex2_op_i        (ex2_q.op),
        .ex2_acc_i       (ex2_acc_i),
        .ex2_result_o    (mac_result),
        .ex2_acc_result_o(mac_acc_result)
    );
  end else begin : gen_no_mac
    // Unused without a multiply-accumulate unit
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_acc;
    assign unused_acc = ^ex2_acc_i;
    /* verilator lint_on UNUSEDSIGNAL */
    assign mac_result = '0;
    assign mac_acc_result = '0;
  end

  // EX2 and CK
  cor_lane_ex2 #(
      .HAS_MEM_PATH(HAS_MEM_PATH),
      .SHADOW_SIDE (LANE >= NUM_PAIRS)
  ) u_ex2 (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ex2_valid_i     (ex2_valid_q),
      .ex2_i           (ex2_q),
      .mem_rsp_i       (mem_rsp_i),
      .mem_wait_i      (mem_wait_i),
      .mac_result_i    (mac_result),
      .mac_acc_result_i(mac_acc_result),
      .div_i           (ex2_div),
      .div_result_i    (div_result),
      .work_o          (ex2_work),
      .hold_ex2_i      (hold_ex2_i),
      .kill_ex2_i      (kill_ex2_i),
      .hold_ck_i       (hold_ck_i),
      .kill_ck_i       (kill_ck_i),
      .ex2_fwd_o       (ex2_fwd_o),
      .ck_rec_o        (ck_rec_o),
      .ck_fwd_o        (ck_fwd_o),
      .ck_acc_fwd_o    (ck_acc_fwd_o)
  );

  // Assertions
  `COR_STATIC_ASSERT(gen_lane_check, LANE < 2 * NUM_PAIRS, "cor_lane: LANE out of range")

  `COR_ASSERT_KNOWN(a_lane_control_known, {hold_ex1_i, kill_ex1_i, hold_ex2_i, kill_ex2_i,
                                           hold_ck_i, kill_ck_i, ex1_rec_i.valid})
  `COR_ASSERT(a_lane_slot_range, ex1_rec_i.valid |-> (32'(ex1_rec_i.slot) < NUM_SLOTS))
  `COR_ASSERT(a_lane_no_request_on_fault,
              mem_req_o.valid |-> !ex1_exc_valid && !mem_misaligned
                                  && (mem_in_dtcm || mem_in_window || mem_in_device))
  `COR_ASSERT(a_lane_wait_needs_divide, div_wait_o |-> ex2_div && ex2_valid_q)
  `COR_ASSERT(a_lane_direct_target, work && is_branch && op != OP_JALR |-> branch_target == slot_pc + dec.imm)
  `COR_ASSERT(a_lane_branch_agrees,
              work && is_branch |-> branch_agrees == ((branch_taken ? branch_target : ex1_rec_i.grp.next_pc)
                                                      == (ex1_rec_i.pred.taken ? ex1_rec_i.pred.target
                                                                               : ex1_rec_i.grp.next_pc)))
  `COR_ASSERT(a_lane_killed_leaves_ex2, kill_ex2_i || (kill_ex1_i && !hold_ex2_i) |=> !ex2_valid_q)

endmodule
