// Execution lane

`include "cor_assert.svh"

module cor_lane
  import cor_pkg::*;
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
    input logic      ex1_ecc_fatal_i,

    // Hold and kill
    input logic hold_ex1_i,
    input logic kill_ex1_i,
    input logic hold_ex2_i,
    input logic kill_ex2_i,
    input logic hold_ck_i,
    input logic kill_ck_i,

    // EX1 results
    output logic     stall_ex1_o,
    output logic     br_valid_o,
    output logic     br_taken_o,
    output word_t    br_target_o,
    output mem_req_t mem_req_o,

    // CSR read in EX1
    output logic  [CSR_W-1:0] csr_raddr_o,
    output logic              csr_rd_o,
    output logic              csr_will_write_o,
    input  word_t             csr_rdata_i,
    input  logic              csr_illegal_i,

    // Memory protection of the data address
    input logic mpu_deny_i,

    // Divider reuse
    input logic div_reuse_ok_i,
    input logic div_flush_i,

    // EX2
    input  mem_rsp_t mem_rsp_i,
    output dword_t   ex2_acc_base_o,
    output logic     ex2_acc_re_o,
    output acc_t     ex2_acc_o,
    input  dword_t   ex2_acc_i,
    output fwd_t     ex2_fwd_o,

    // CK
    output ck_rec_t  ck_rec_o,
    output fwd_t     ck_fwd_o,
    output acc_fwd_t ck_acc_fwd_o
);

  localparam int unsigned DTCM_WORD_W = cor_secded_pkg::DTCM_ADDR_W;

  typedef struct packed {
    role_e            role;
    slot_t            slot;
    logic             checked;
    grp_t             grp;
    op_e              op;
    word_t            result;
    logic             ready;
    reg_t             rd;
    logic             rd_we;
    acc_t             acc;
    logic             acc_re;
    logic             acc_we;
    logic             ld_en;
    logic             st_en;
    logic             sign_ext;
    word_t            mem_addr;
    mem_size_e        mem_size;
    word_t            st_data;
    logic [3:0]       st_strb;
    logic             br_taken;
    word_t            br_target;
    logic             csr_we;
    logic [CSR_W-1:0] csr;
    word_t            csr_wdata;
    logic             exc_valid;
    exc_e             exc_cause;
    word_t            exc_tval;
    logic             ecc_err;
    logic             ecc_fatal;
  } ex2_reg_t;

  // Operation classes
  function automatic logic in_range(op_e op, op_e first, op_e last);
    return (op >= first) && (op <= last);
  endfunction

  // Register numbers other than rs1 and the decode class are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  dec_t                                                dec;
  /* verilator lint_on UNUSEDSIGNAL */
  op_e                                                 op;
  logic                                                work;
  word_t                                               slot_pc;
  word_t                                               b_value;
  logic                                                is_alu;
  logic                                                is_dsp;
  logic                                                is_branch;
  logic                                                is_link;
  logic                                                is_load;
  logic                                                is_store;
  logic                                                is_mac;
  logic                                                is_div;
  logic                                                is_csr;
  logic                                                unit_missing;

  // EX1 units
  word_t                                               alu_result;
  word_t                                               dsp_result;
  logic                                                branch_taken;
  word_t                                               branch_target;
  word_t                                               branch_link;
  logic                                                branch_misaligned;
  word_t                                               div_result;
  logic                                                div_valid;
  logic                                                div_busy;

  // Address generation
  word_t                                               mem_addr;
  mem_size_e                                           mem_size;
  logic                                                mem_sign_ext;
  logic                                                mem_misaligned;
  logic                                                mem_in_dtcm;
  logic                                                mem_in_window;
  word_t                                               st_data;
  logic                          [                3:0] st_strb;

  // CSR update
  word_t                                               csr_source;
  logic                                                csr_writes;
  word_t                                               csr_wdata;

  // EX1 outcome
  logic                                                ex1_exc_valid;
  exc_e                                                ex1_exc_cause;
  word_t                                               ex1_exc_tval;
  word_t                                               ex1_result;
  logic                                                ex1_advance;
  ex2_reg_t                                            ex2_d;
  ex2_reg_t                                            ex2_q;
  logic                                                ex2_valid_q;
  dword_t                                              ex2_acc_base_q;

  // EX2 outcome
  logic                                                ex2_work;
  logic                                                ex2_is_mac;
  word_t                                               mac_result;
  dword_t                                              mac_acc_result;
  logic                          [               15:0] load_shifted;
  word_t                                               load_value;
  logic                                                load_checked;
  // Only the flags of the check are used, the data path takes the raw word
  /* verilator lint_off UNUSEDSIGNAL */
  cor_secded_pkg::secded32_res_t                       dtcm_result;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                ex2_advance;
  // The valid bit of ck_d is replaced by the register's own
  /* verilator lint_off UNUSEDSIGNAL */
  ck_rec_t                                             ck_d;
  /* verilator lint_on UNUSEDSIGNAL */
  ck_rec_t                                             ck_q;
  logic                                                ck_valid_q;
  logic                          [$bits(ck_rec_t)-2:0] ck_payload_q;

  assign dec = ex1_rec_i.dec;
  assign op = dec.op;
  assign work = ex1_rec_i.valid && (ex1_rec_i.role != ROLE_IDLE);
  assign slot_pc = ex1_rec_i.grp.bundle_pc + {{(XLEN - SLOT_W - 2) {1'b0}}, ex1_rec_i.slot, 2'b00};
  assign b_value = dec.b_imm ? dec.imm : ex1_b_i;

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
      .taken_o     (branch_taken),
      .target_o    (branch_target),
      .link_o      (branch_link),
      .misaligned_o(branch_misaligned)
  );

  // Generate the address and check it
  assign mem_addr = ex1_a_i + dec.imm;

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
    end else if (ex1_ecc_fatal_i) begin
      ex1_exc_cause = EXC_MACHINE_CHECK;
      ex1_exc_tval  = '0;
    end else if (is_csr && csr_illegal_i) begin
      ex1_exc_cause = EXC_ILLEGAL;
    end else if (is_branch && branch_misaligned) begin
      ex1_exc_cause = EXC_INSTR_MISALIGNED;
      ex1_exc_tval  = branch_target;
    end else if ((is_load || is_store) && mem_misaligned) begin
      ex1_exc_cause = is_load ? EXC_LOAD_MISALIGNED : EXC_STORE_MISALIGNED;
      ex1_exc_tval  = mem_addr;
    end else if ((is_load || is_store) && ((!mem_in_dtcm && !mem_in_window) || mpu_deny_i)) begin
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
  assign br_valid_o  = work && is_branch && !ex1_rec_i.exc_valid;
  assign br_taken_o  = branch_taken;
  assign br_target_o = branch_target;

  // Run the divider
  assign div_valid   = work && is_div && !ex1_rec_i.exc_valid && !ex1_ecc_fatal_i;

  if (HAS_MAC) begin : gen_div
    cor_div u_div (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .valid_i   (div_valid),
        .hold_i    (hold_ex1_i),
        .kill_i    (kill_ex1_i),
        .op_i      (op),
        .a_i       (ex1_a_i),
        .b_i       (ex1_b_i),
        .pc_i      (ex1_rec_i.grp.bundle_pc),
        .slot_i    (ex1_rec_i.slot),
        .reuse_ok_i(div_reuse_ok_i),
        .flush_i   (div_flush_i),
        .busy_o    (div_busy),
        .result_o  (div_result)
    );
  end else begin : gen_no_div
    // Unused without a divider
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_div;
    assign unused_div = div_valid ^ div_reuse_ok_i ^ div_flush_i;
    /* verilator lint_on UNUSEDSIGNAL */
    assign div_busy   = 1'b0;
    assign div_result = '0;
  end

  assign stall_ex1_o = div_busy;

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
    end else if (is_div) begin
      ex1_result = div_result;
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
    ex2_d.ready    = !(is_load || is_mac);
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
    ex2_d.exc_valid = ex1_exc_valid;
    ex2_d.exc_cause = ex1_exc_cause;
    ex2_d.exc_tval  = ex1_exc_tval;
    ex2_d.ecc_err   = work && ex1_ecc_err_i;
    ex2_d.ecc_fatal = work && ex1_ecc_fatal_i;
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

  always_ff @(posedge clk_i) begin
    if (!hold_ex2_i && ex1_advance) begin
      ex2_q <= ex2_d;
    end
  end

  // Carry the accumulator operand
  // While EX2 is held the carried value is refreshed from the bypassed operand. A writer that
  // leaves WB in the meantime would otherwise be lost, because the EX2 bypass sees only CK and WB.
  always_ff @(posedge clk_i) begin
    if (!hold_ex2_i && ex1_advance) begin
      ex2_acc_base_q <= ex1_acc_i;
    end else if (hold_ex2_i && ex2_valid_q) begin
      ex2_acc_base_q <= ex2_acc_i;
    end
  end

  assign ex2_acc_base_o = ex2_acc_base_q;
  assign ex2_acc_re_o = ex2_valid_q && ex2_q.acc_re;
  assign ex2_acc_o = ex2_q.acc;

  // Multiply-accumulate unit
  assign ex2_work = ex2_valid_q && (ex2_q.role != ROLE_IDLE);
  assign ex2_is_mac = in_range(ex2_q.op, OP_MUL, OP_ACCCLR);

  if (HAS_MAC) begin : gen_mac
    cor_mac u_mac (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .load_i          (!hold_ex2_i && ex1_advance),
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

  // Align the load data
  always_comb begin
    load_shifted = 16'(mem_rsp_i.word >> {ex2_q.mem_addr[1:0], 3'b000});
    unique case (ex2_q.mem_size)
      SIZE_B:
      load_value = ex2_q.sign_ext ? {{24{load_shifted[7]}}, load_shifted[7:0]} :
          XLEN'(load_shifted[7:0]);
      SIZE_H:
      load_value = ex2_q.sign_ext ? {{16{load_shifted[15]}}, load_shifted} : XLEN'(load_shifted);
      default: load_value = mem_rsp_i.word;
    endcase
  end

  // Check the bank codeword beside the data path
  assign dtcm_result = cor_secded_pkg::dtcm_check(
      mem_rsp_i.bank_cw, ex2_q.mem_addr[DTCM_WORD_W+1:2]
  );
  assign load_checked = HAS_MEM_PATH && ex2_work && ex2_q.ld_en && !ex2_q.exc_valid &&
      mem_rsp_i.valid;

  // Build the CK register input
  always_comb begin
    ck_d           = '0;
    ck_d.role      = ex2_q.role;
    ck_d.slot      = ex2_q.slot;
    ck_d.checked   = ex2_q.checked;
    ck_d.grp       = ex2_q.grp;
    ck_d.op        = ex2_q.op;
    ck_d.rd        = ex2_q.rd;
    ck_d.rd_we     = ex2_q.rd_we;
    ck_d.acc       = ex2_q.acc;
    ck_d.acc_we    = ex2_q.acc_we;
    ck_d.ld_en     = ex2_q.ld_en;
    ck_d.st_en     = ex2_q.st_en;
    ck_d.mem_addr  = ex2_q.mem_addr;
    ck_d.mem_size  = ex2_q.mem_size;
    ck_d.st_data   = ex2_q.st_data;
    ck_d.st_strb   = ex2_q.st_strb;
    ck_d.br_taken  = ex2_q.br_taken;
    ck_d.br_target = ex2_q.br_target;
    ck_d.csr_we    = ex2_q.csr_we;
    ck_d.csr       = ex2_q.csr;
    ck_d.csr_wdata = ex2_q.csr_wdata;
    ck_d.exc_valid = ex2_q.exc_valid;
    ck_d.exc_cause = ex2_q.exc_cause;
    ck_d.exc_tval  = ex2_q.exc_tval;
    ck_d.ecc_err   = ex2_q.ecc_err;
    ck_d.ecc_fatal = ex2_q.ecc_fatal;

    if (ex2_q.ld_en) begin
      ck_d.result = load_value;
    end else if (ex2_is_mac) begin
      ck_d.result = mac_result;
    end else begin
      ck_d.result = ex2_q.result;
    end
    if (ex2_q.acc_we) begin
      ck_d.acc_result = mac_acc_result;
    end

    // Raise load faults found in EX2
    if (load_checked) begin
      ck_d.ecc_err = ex2_q.ecc_err || dtcm_result.err || mem_rsp_i.fwd_err;
      if (mem_rsp_i.exc_valid) begin
        ck_d.exc_valid = 1'b1;
        ck_d.exc_cause = mem_rsp_i.exc_cause;
        ck_d.exc_tval  = ex2_q.mem_addr;
      end else if (dtcm_result.fatal) begin
        ck_d.exc_valid = 1'b1;
        ck_d.exc_cause = EXC_LOAD_ACCESS;
        ck_d.exc_tval  = ex2_q.mem_addr;
      end
    end
  end

  // CK register
  assign ex2_advance = ex2_valid_q && !hold_ex2_i && !kill_ex2_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ck_valid_q <= 1'b0;
    end else if (kill_ck_i) begin
      ck_valid_q <= 1'b0;
    end else if (!hold_ck_i) begin
      ck_valid_q <= ex2_advance;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!hold_ck_i && ex2_advance) begin
      ck_payload_q <= ck_d[$bits(ck_rec_t)-2:0];
    end
  end

  assign ck_q = {ck_valid_q, ck_payload_q};

  assign ck_rec_o = ck_q;

  // Bypass views
  always_comb begin
    ex2_fwd_o            = '0;
    ex2_fwd_o.valid      = ex2_valid_q;
    ex2_fwd_o.role       = ex2_q.role;
    ex2_fwd_o.slot       = ex2_q.slot;
    ex2_fwd_o.checked    = ex2_q.checked;
    ex2_fwd_o.rd         = ex2_q.rd;
    ex2_fwd_o.rd_we      = ex2_q.rd_we;
    ex2_fwd_o.ready      = ex2_q.ready;
    ex2_fwd_o.data       = ex2_q.result;

    ck_fwd_o             = '0;
    ck_fwd_o.valid       = ck_q.valid;
    ck_fwd_o.role        = ck_q.role;
    ck_fwd_o.slot        = ck_q.slot;
    ck_fwd_o.checked     = ck_q.checked;
    ck_fwd_o.rd          = ck_q.rd;
    ck_fwd_o.rd_we       = ck_q.rd_we;
    ck_fwd_o.ready       = 1'b1;
    ck_fwd_o.data        = ck_q.result;

    ck_acc_fwd_o         = '0;
    ck_acc_fwd_o.valid   = ck_q.valid;
    ck_acc_fwd_o.role    = ck_q.role;
    ck_acc_fwd_o.slot    = ck_q.slot;
    ck_acc_fwd_o.checked = ck_q.checked;
    ck_acc_fwd_o.acc     = ck_q.acc;
    ck_acc_fwd_o.acc_we  = ck_q.acc_we;
    ck_acc_fwd_o.data    = ck_q.acc_result;
  end

  // Assertions
  `COR_STATIC_ASSERT(gen_lane_check, LANE < 2 * NUM_PAIRS, "cor_lane: LANE out of range")

  `COR_ASSERT_KNOWN(a_lane_control_known, {hold_ex1_i, kill_ex1_i, hold_ex2_i, kill_ex2_i,
                                           hold_ck_i, kill_ck_i, ex1_rec_i.valid})
  `COR_ASSERT(a_lane_slot_range, ex1_rec_i.valid |-> (32'(ex1_rec_i.slot) < NUM_SLOTS))
  `COR_ASSERT(
      a_lane_no_request_on_fault,
      mem_req_o.valid |-> !ex1_exc_valid && !mem_misaligned && (mem_in_dtcm || mem_in_window))
  `COR_ASSERT(a_lane_stall_needs_divide, stall_ex1_o |-> div_valid)
  if (HAS_MEM_PATH) begin : gen_load_assert
    logic load_leaves;
    assign load_leaves = ex2_work && ex2_q.ld_en && !ex2_q.exc_valid && !hold_ex2_i && !kill_ex2_i;
    `COR_ASSERT(a_lane_load_response, load_leaves |-> mem_rsp_i.valid)
  end
  `COR_ASSERT(a_lane_ck_known, ck_q.valid |-> !$isunknown(ck_q))
  `COR_ASSERT(a_lane_killed_leaves_ex2, kill_ex2_i || (kill_ex1_i && !hold_ex2_i) |=> !ex2_valid_q)
  `COR_ASSERT(a_lane_killed_never_ck, kill_ck_i || (kill_ex2_i && !hold_ck_i) |=> !ck_q.valid)

endmodule
