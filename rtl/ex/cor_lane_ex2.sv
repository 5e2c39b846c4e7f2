// Lane EX2 and CK stages

`include "cor_assert.svh"

module cor_lane_ex2
  import cor_pkg::*;
  import cor_ex_pkg::*;
#(
    parameter bit HAS_MEM_PATH = 1'b1,
    parameter bit SHADOW_SIDE  = 1'b0
) (
    input logic clk_i,
    // Assertions use the reset in their disable clause, which the linter counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // EX2 register loaded by the lane, whose accumulator read flag is the lane's concern
    input logic      ex2_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input lane_ex2_t ex2_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Operands and results of EX2
    input  mem_rsp_t mem_rsp_i,
    input  logic     mem_wait_i,
    input  word_t    mac_result_i,
    input  dword_t   mac_acc_result_i,
    input  logic     div_i,
    input  word_t    div_result_i,
    output logic     work_o,

    // Hold and kill
    input logic hold_ex2_i,
    input logic kill_ex2_i,
    input logic hold_ck_i,
    input logic kill_ck_i,

    // CK register and bypass views
    output fwd_t     ex2_fwd_o,
    output ck_rec_t  ck_rec_o,
    output fwd_t     ck_fwd_o,
    output acc_fwd_t ck_acc_fwd_o
);

  localparam int unsigned DTCM_WORD_W = cor_secded_pkg::DTCM_ADDR_W;

  logic                                                work;
  logic                                                is_mac;
  logic                          [               15:0] load_shifted;
  word_t                                               load_value;
  logic                                                load_checked;
  // Only the flags of the check are used, the data path takes the raw word
  /* verilator lint_off UNUSEDSIGNAL */
  cor_secded_pkg::secded32_res_t                       dtcm_result;
  /* verilator lint_on UNUSEDSIGNAL */
  ex2_capture_t                                        live;
  ex2_capture_t                                        taken;
  ex2_capture_t                                        capture_q;
  logic                                                captured_q;
  logic                                                capture;
  logic                                                advance;
  // The valid bit of ck_d is replaced by the register's own
  /* verilator lint_off UNUSEDSIGNAL */
  ck_rec_t                                             ck_d;
  /* verilator lint_on UNUSEDSIGNAL */
  ck_rec_t                                             ck_q;
  logic                                                ck_valid_q;
  logic                          [$bits(ck_rec_t)-2:0] ck_payload_q;

  assign work   = ex2_valid_i && (ex2_i.role != ROLE_IDLE);
  assign is_mac = (ex2_i.op >= OP_MUL) && (ex2_i.op <= OP_ACCCLR);
  assign work_o = work;

  // Align the load data
  always_comb begin
    load_shifted = 16'(mem_rsp_i.word >> {ex2_i.mem_addr[1:0], 3'b000});
    unique case (ex2_i.mem_size)
      SIZE_B:
      load_value = ex2_i.sign_ext ? {{24{load_shifted[7]}}, load_shifted[7:0]} :
          XLEN'(load_shifted[7:0]);
      SIZE_H:
      load_value = ex2_i.sign_ext ? {{16{load_shifted[15]}}, load_shifted} : XLEN'(load_shifted);
      default: load_value = mem_rsp_i.word;
    endcase
  end

  // Check the bank codeword beside the data path
  assign dtcm_result = cor_secded_pkg::dtcm_check(
      mem_rsp_i.bank_cw, ex2_i.mem_addr[DTCM_WORD_W+1:2]
  );
  assign load_checked = HAS_MEM_PATH && work && ex2_i.ld_en && !ex2_i.exc_valid && mem_rsp_i.valid;

  // Collect the results of this cycle
  always_comb begin
    live.acc_result = ex2_i.acc_we ? mac_acc_result_i : '0;
    live.ecc_err    = ex2_i.ecc_err;
    live.exc_valid  = ex2_i.exc_valid;
    live.exc_cause  = ex2_i.exc_cause;
    live.exc_tval   = ex2_i.exc_tval;
    if (ex2_i.ld_en) begin
      live.result = load_value;
    end else if (is_mac) begin
      live.result = mac_result_i;
    end else begin
      live.result = ex2_i.result;
    end

    // Raise load faults found in EX2
    if (load_checked) begin
      live.ecc_err = ex2_i.ecc_err || dtcm_result.err || mem_rsp_i.fwd_err;
      if (mem_rsp_i.exc_valid) begin
        live.exc_valid = 1'b1;
        live.exc_cause = mem_rsp_i.exc_cause;
        live.exc_tval  = ex2_i.mem_addr;
      end else if (dtcm_result.fatal) begin
        // A read behind an operand or forwarding error is withheld on every pass instead
        live.ecc_err   = 1'b1;
        live.exc_valid = 1'b1;
        live.exc_cause = (ex2_i.ecc_err || mem_rsp_i.fwd_err) ? EXC_LOAD_ACCESS : EXC_LOAD_UNCORR;
        live.exc_tval  = ex2_i.mem_addr;
      end
    end

    // Raise store faults found in EX2
    if (HAS_MEM_PATH && work && ex2_i.st_en && !ex2_i.exc_valid && mem_rsp_i.valid
        && mem_rsp_i.exc_valid) begin
      live.exc_valid = 1'b1;
      live.exc_cause = mem_rsp_i.exc_cause;
      live.exc_tval  = ex2_i.mem_addr;
    end
  end

  // Keep the first results of a group that waits
  // Load data, forwarded store data and the accumulate operand are taken in the group's first
  // cycle that has no memory wait. The producers they came from can commit while a divide
  // holds the group, and would then be in no bypass stage.
  assign capture = ex2_valid_i && !captured_q && !mem_wait_i;
  assign advance = ex2_valid_i && !hold_ex2_i && !kill_ex2_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      captured_q <= 1'b0;
    end else if (kill_ex2_i || !hold_ex2_i) begin
      captured_q <= 1'b0;
    end else if (capture) begin
      captured_q <= 1'b1;
    end
  end

  // Load the kept results until the capture, which keeps the hold off their enable
  always_ff @(posedge clk_i) begin
    if (!captured_q) begin
      capture_q <= live;
    end
  end

  assign taken = captured_q ? capture_q : live;

  // Build the CK register input
  always_comb begin
    ck_d            = '0;
    ck_d.role       = ex2_i.role;
    ck_d.slot       = ex2_i.slot;
    ck_d.checked    = ex2_i.checked;
    ck_d.grp        = ex2_i.grp;
    ck_d.op         = ex2_i.op;
    ck_d.rd         = ex2_i.rd;
    ck_d.rd_we      = ex2_i.rd_we;
    ck_d.acc        = ex2_i.acc;
    ck_d.acc_we     = ex2_i.acc_we;
    ck_d.ld_en      = ex2_i.ld_en;
    ck_d.st_en      = ex2_i.st_en;
    ck_d.mem_addr   = ex2_i.mem_addr;
    ck_d.mem_size   = ex2_i.mem_size;
    ck_d.st_data    = ex2_i.st_data;
    ck_d.st_strb    = ex2_i.st_strb;
    ck_d.br_taken   = ex2_i.br_taken;
    ck_d.br_target  = ex2_i.br_target;
    ck_d.csr_we     = ex2_i.csr_we;
    ck_d.csr        = ex2_i.csr;
    ck_d.csr_wdata  = ex2_i.csr_wdata;
    ck_d.ecc_fatal  = ex2_i.ecc_fatal;
    ck_d.result     = div_i ? div_result_i : taken.result;
    ck_d.acc_result = taken.acc_result;
    ck_d.ecc_err    = taken.ecc_err;
    ck_d.exc_valid  = taken.exc_valid;
    ck_d.exc_cause  = taken.exc_cause;
    ck_d.exc_tval   = taken.exc_tval;
  end

  // CK register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ck_valid_q <= 1'b0;
    end else if (kill_ck_i) begin
      ck_valid_q <= 1'b0;
    end else if (!hold_ck_i) begin
      ck_valid_q <= advance;
    end
  end

  // Load the CK payload on the CK hold alone, and mark it valid only when EX2 advances
  always_ff @(posedge clk_i) begin
    if (!hold_ck_i) begin
      ck_payload_q <= ck_d[$bits(ck_rec_t)-2:0];
    end
  end

  assign ck_q = {ck_valid_q, ck_payload_q};
  assign ck_rec_o = ck_q;

  // Bypass views
  always_comb begin
    ex2_fwd_o            = '0;
    ex2_fwd_o.valid      = ex2_valid_i;
    ex2_fwd_o.role       = ex2_i.role;
    ex2_fwd_o.slot       = ex2_i.slot;
    ex2_fwd_o.checked    = ex2_i.checked;
    ex2_fwd_o.rd         = ex2_i.rd;
    ex2_fwd_o.rd_we      = ex2_i.rd_we;
    ex2_fwd_o.ready      = ex2_i.ready;
    ex2_fwd_o.data       = ex2_i.result;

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

  // Expect a response for every load that this lane's memory path was asked for
  // A shadow-side lane that runs its own slot holds no memory slot, so a load there breaks a
  // bundle rule and is never requested. Only the lowest offending slot of a bundle carries the
  // illegal flag, so that load can reach EX2 without a flag of its own behind an earlier one.
  if (HAS_MEM_PATH) begin : gen_load_assert
    logic load_leaves;
    assign load_leaves = work && ex2_i.ld_en && !ex2_i.exc_valid && !hold_ex2_i && !kill_ex2_i
                         && ex2_i.role == (SHADOW_SIDE ? ROLE_SHADOW : ROLE_MAIN);
    `COR_ASSERT(a_lane_load_response, load_leaves && !captured_q |-> mem_rsp_i.valid)
  end

  `COR_ASSERT(a_lane_capture_once, captured_q |-> ex2_valid_i)
  `COR_ASSERT(a_lane_capture_stable, captured_q && $past(captured_q) |-> $stable(capture_q))
  `COR_ASSERT(a_lane_ck_known, ck_q.valid |-> !$isunknown(ck_q))
  `COR_ASSERT(a_lane_killed_never_ck, kill_ck_i || (kill_ex2_i && !hold_ck_i) |=> !ck_q.valid)

endmodule
