// Core register read and execute lanes

`include "cor_assert.svh"

module cor_execute
  import cor_pkg::*;
  import cor_core_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8,
    parameter scheme_e SCHEME = SCHEME_PAIRED,
    parameter int unsigned PHASE_ENTRIES = 64,
    parameter int unsigned NUM_REGS = 64,
    parameter int unsigned ITCM_BYTES = 128 * 1024,
    parameter int unsigned DTCM_BYTES = 256 * 1024,
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned NUM_PAIRS = 4,
    parameter int unsigned NUM_MEM = 2,
    parameter int unsigned NUM_GPR_WR = 8,
    parameter int unsigned NUM_MAC = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Stage controls
    input logic hold_rr_i,
    input logic kill_rr_i,
    input logic hold_ex1_i,
    input logic kill_ex1_i,
    input logic hold_ex2_i,
    input logic kill_ex2_i,
    input logic hold_ck_i,
    input logic kill_ck_i,
    input logic div_block_i,
    input logic withhold_i,
    input logic entry_i,
    input logic [NUM_PAIRS-1:0] faulty_pairs_i,

    // Stage records
    input  lane_rec_t [NUM_LANES-1:0] rr_rec_i,
    input  src_regs_t [MAX_SLOTS-1:0] d_slot_src_i,
    input  slot_t     [NUM_LANES-1:0] d_slot_i,
    output lane_rec_t [NUM_LANES-1:0] ex1_rec_o,
    output logic                      ex1_new_o,
    output logic      [NUM_LANES-1:0] ex2_valid_o,
    output ck_rec_t   [NUM_LANES-1:0] ck_rec_o,

    // Branches and dividers
    output logic  [NUM_LANES-1:0] br_valid_o,
    output logic  [NUM_LANES-1:0] br_taken_o,
    output word_t [NUM_LANES-1:0] br_target_o,
    output logic  [NUM_LANES-1:0] br_agrees_o,
    output logic                  ex1_fall_agrees_o,
    output logic  [NUM_LANES-1:0] div_ex2_o,
    output logic  [NUM_LANES-1:0] div_wait_o,
    output logic  [NUM_LANES-1:0] div_exc_o,
    output logic                  ex2_flush_o,

    // Register writes at commit and the write-back bypass
    input  gpr_wr_t  [NUM_GPR_WR-1:0] gpr_wr_i,
    input  acc_wr_t  [   NUM_MAC-1:0] acc_wr_i,
    input  fwd_t     [ NUM_LANES-1:0] wb_fwd_i,
    input  acc_fwd_t [ NUM_LANES-1:0] wb_acc_fwd_i,
    output logic                      gpr_fix_o,
    output logic                      acc_fix_o,

    // CSR port
    input  csr_wr_t csr_wr_i,
    output csr_rd_t csr_rd_o,
    output csr_wr_t csr_wr_o,
    input  word_t   csr_rdata_i,
    input  logic    csr_illegal_i,
    input  word_t   minstret_low_i,

    // Debug register commands
    input  logic                  dbg_cmd_valid_i,
    input  cor_sys_pkg::dbg_cmd_t dbg_cmd_i,
    input  logic                  dbg_halted_i,
    output logic                  dbg_cmd_done_o,
    output logic                  dbg_cmd_error_o,
    output dword_t                dbg_cmd_rdata_o,
    output logic                  dbg_restart_o,

    // Data permission, one port per memory lane
    output word_t [2*NUM_MEM-1:0] mpu_base_o,
    output word_t [2*NUM_MEM-1:0] mpu_offset_o,
    output logic  [2*NUM_MEM-1:0] mpu_store_o,
    input  logic  [2*NUM_MEM-1:0] mpu_deny_i,

    // Load-store unit
    output mem_req_t [  NUM_MEM-1:0] mem_req_o,
    output mem_req_t [  NUM_MEM-1:0] mem_shadow_req_o,
    input  mem_rsp_t [  NUM_MEM-1:0] mem_rsp_i,
    input  mem_rsp_t [  NUM_MEM-1:0] mem_shadow_rsp_i,
    input  logic                     mem_wait_i,
    input  logic     [  NUM_MEM-1:0] mem_cut_i,
    output word_t    [  NUM_MEM-1:0] mem_pc_o,
    output logic                     ex1_group_ecc_o,
    output logic     [MAX_SLOTS-1:0] ex2_exc_slots_o
);

  // Lanes of pairs 0 and 1 carry the multiply-accumulate unit and the divider
  function automatic logic [NUM_LANES-1:0] mac_lane_mask();
    logic [NUM_LANES-1:0] mask;
    mask = '0;
    mask[0] = 1'b1;
    mask[1] = 1'b1;
    mask[NUM_PAIRS] = 1'b1;
    if (NUM_PAIRS + 1 < NUM_LANES) begin
      mask[NUM_PAIRS+1] = 1'b1;
    end
    return mask;
  endfunction

  localparam logic [NUM_LANES-1:0] MAC_LANES = mac_lane_mask();

  // Memory paths sit on the lanes of the memory ports and their shadows
  function automatic logic [NUM_LANES-1:0] mem_lane_mask();
    logic [NUM_LANES-1:0] mask;
    mask = '0;
    for (int port = 0; port < NUM_MEM; port++) begin
      mask[port] = 1'b1;
      mask[port+NUM_PAIRS] = 1'b1;
    end
    return mask;
  endfunction

  localparam logic [NUM_LANES-1:0] MEM_LANES = mem_lane_mask();

  // Window offsets that the configuration registers refuse, as their own decode answers
  function automatic logic window_refused(logic [REG_ADDR_W-1:0] offset, logic write);
    logic [8:0] low;
    low = offset[8:0];
    unique case (offset[11:10])
      // Mode and identification
      2'd0: return !(offset == 12'h000 || (offset == 12'h004 && !write));
      // Phase table, built in the paired scheme only
      2'd1:
      return SCHEME != SCHEME_PAIRED || 32'(offset[9:4]) >= PHASE_ENTRIES || offset[3:2] == 2'd3;
      // Interrupt controller
      2'd2: return !(offset[9:8] == 2'b00 && (offset[7:3] <= 5'd2 || offset[7:5] == 3'd1));
      // Safety manager and self-test
      default: begin
        if (!offset[9]) begin
          return !(low == 9'h000 || low == 9'h008
                   || (!write && (low == 9'h004 || (low >= 9'h010 && low <= 9'h01c)
                                  || (low >= 9'h040 && low < 9'h08c))));
        end
        return !(low == 9'h000 || low == 9'h004 || (!write && low >= 9'h008 && low <= 9'h010));
      end
    endcase
  endfunction

  // Operands
  word_t [NUM_LANES-1:0] ex1_a;
  br_pre_t [NUM_LANES-1:0] ex1_br;
  word_t [NUM_LANES-1:0] ex1_b;
  dword_t [NUM_LANES-1:0] ex1_acc;
  logic [NUM_LANES-1:0] ex1_ecc_err;
  logic [NUM_LANES-1:0] ex1_gpr_fatal;
  logic [NUM_LANES-1:0] ex1_acc_fatal;

  // Bypass views
  fwd_t [NUM_LANES-1:0] ex2_fwd;
  acc_fwd_t [NUM_LANES-1:0] ex2_acc_fwd;
  logic [NUM_LANES-1:0] ex2_rd_last;
  logic [NUM_LANES-1:0] ex2_acc_last;
  fwd_t [NUM_LANES-1:0] ck_fwd;
  acc_fwd_t [NUM_LANES-1:0] ck_acc_fwd;
  logic [NUM_LANES-1:0] ck_rd_last;
  logic [NUM_LANES-1:0] ck_acc_last;
  /* verilator lint_off UNUSEDSIGNAL */
  dword_t [NUM_LANES-1:0] ex2_acc_base;
  acc_t [NUM_LANES-1:0] ex2_acc_index;
  logic [NUM_LANES-1:0] ex2_acc_read;
  /* verilator lint_on UNUSEDSIGNAL */
  dword_t [NUM_LANES-1:0] ex2_acc;

  // Register files
  reg_t [2*NUM_LANES-1:0] gpr_raddr;
  word_t [2*NUM_LANES-1:0] gpr_rdata;
  logic [2*NUM_LANES-1:0] gpr_rerr;
  logic [2*NUM_LANES-1:0] gpr_rfatal;
  logic [2*NUM_LANES-1:0] gpr_rtaken;
  acc_t [NUM_LANES-1:0] acc_raddr;
  dword_t [NUM_LANES-1:0] acc_rdata;
  logic [NUM_LANES-1:0] acc_rerr;
  logic [NUM_LANES-1:0] acc_rfatal;
  logic [NUM_LANES-1:0] acc_rtaken;
  reg_t [2*NUM_LANES-1:0] gpr_raddr_port;
  gpr_wr_t [NUM_GPR_WR-1:0] gpr_wr_port;
  acc_t [NUM_LANES-1:0] acc_raddr_port;
  acc_wr_t [NUM_MAC-1:0] acc_wr_port;

  // Lane outputs. Only the memory lanes' requests and the multiply lanes' accumulator
  // operands are used, so the other lanes' bits are left unread.
  /* verilator lint_off UNUSEDSIGNAL */
  mem_req_t [NUM_LANES-1:0] lane_mem_req;
  logic [NUM_LANES-1:0][CSR_W-1:0] lane_csr_raddr;
  logic [NUM_LANES-1:0] lane_csr_rd;
  logic [NUM_LANES-1:0] lane_csr_will_write;
  /* verilator lint_on UNUSEDSIGNAL */

  // Divider engines of the lanes
  logic [NUM_LANES-1:0] div_skip;
  logic [NUM_LANES-1:0] div_cut;
  logic [NUM_LANES-1:0] retry_skip_q;
  logic [NUM_LANES-1:0] ex1_exc;
  cor_ex_pkg::div_peer_t [NUM_LANES-1:0] div_peer;
  cor_secded_pkg::chk32_t [2*NUM_LANES-1:0] gpr_rcheck;

  // CSR port
  csr_rd_t csr_rd;
  word_t csr_rdata;
  logic [CSR_W-1:0] csr_raddr_port;
  logic csr_rd_port;
  logic csr_will_write_port;
  logic csr_debug_port;
  logic csr_we_port;
  logic [CSR_W-1:0] csr_waddr_port;
  word_t csr_wdata_port;

  // Exceptions of the EX2 and CK groups, which flush the groups behind them
  logic ex2_group_exc;
  logic ck_group_exc;

  always_comb begin
    ex2_group_exc = |div_exc_o;
    ck_group_exc  = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      ck_group_exc = ck_group_exc
                     || (ck_rec_o[lane].valid && ck_rec_o[lane].role != ROLE_IDLE
                         && ck_rec_o[lane].exc_valid);
    end
  end

  // Register read
  cor_regfile #(
      .NUM_REGS(NUM_REGS),
      .NUM_RD  (2 * NUM_LANES),
      .NUM_WR  (NUM_GPR_WR)
  ) u_regfile (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .raddr_i     (gpr_raddr_port),
      .rdata_o     (gpr_rdata),
      .rerr_o      (gpr_rerr),
      .rfatal_o    (gpr_rfatal),
      .rcheck_o    (gpr_rcheck),
      .rtaken_i    (gpr_rtaken),
      .wr_i        (gpr_wr_port),
      .scrub_busy_o(),
      .fix_o       (gpr_fix_o)
  );

  cor_accfile #(
      .NUM_RD(NUM_LANES),
      .NUM_WR(NUM_MAC)
  ) u_accfile (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .raddr_i     (acc_raddr_port),
      .rdata_o     (acc_rdata),
      .rerr_o      (acc_rerr),
      .rfatal_o    (acc_rfatal),
      .rtaken_i    (acc_rtaken),
      .wr_i        (acc_wr_port),
      .scrub_busy_o(),
      .fix_o       (acc_fix_o)
  );

  cor_rr_stage #(
      .NUM_LANES(NUM_LANES),
      .NUM_PAIRS(NUM_PAIRS),
      .MAC_LANES(MAC_LANES)
  ) u_rr_stage (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rr_i           (rr_rec_i),
      .d_slot_src_i   (d_slot_src_i),
      .d_slot_i       (d_slot_i),
      .hold_rr_i      (hold_rr_i),
      .kill_rr_i      (kill_rr_i),
      .gpr_raddr_o    (gpr_raddr),
      .gpr_rdata_i    (gpr_rdata),
      .gpr_rerr_i     (gpr_rerr),
      .gpr_rfatal_i   (gpr_rfatal),
      .gpr_rtaken_o   (gpr_rtaken),
      .acc_raddr_o    (acc_raddr),
      .acc_rdata_i    (acc_rdata),
      .acc_rerr_i     (acc_rerr),
      .acc_rfatal_i   (acc_rfatal),
      .acc_rtaken_o   (acc_rtaken),
      .ex2_fwd_i      (ex2_fwd),
      .ex2_acc_fwd_i  (ex2_acc_fwd),
      .ex2_rd_last_i  (ex2_rd_last),
      .ex2_acc_last_i (ex2_acc_last),
      .ck_fwd_i       (ck_fwd),
      .ck_rd_last_i   (ck_rd_last),
      .ck_acc_last_i  (ck_acc_last),
      .wb_fwd_i       (wb_fwd_i),
      .ck_acc_fwd_i   (ck_acc_fwd),
      .wb_acc_fwd_i   (wb_acc_fwd_i),
      .hold_ex1_i     (hold_ex1_i),
      .kill_ex1_i     (kill_ex1_i),
      .ahead_exc_i    (ex2_group_exc || ck_group_exc),
      .ex1_rec_o      (ex1_rec_o),
      .ex1_br_o       (ex1_br),
      .ex1_a_o        (ex1_a),
      .ex1_b_o        (ex1_b),
      .ex1_acc_o      (ex1_acc),
      .ex1_ecc_err_o  (ex1_ecc_err),
      .ex1_gpr_fatal_o(ex1_gpr_fatal),
      .ex1_acc_fatal_o(ex1_acc_fatal),
      .ex1_new_o      (ex1_new_o)
  );

  // Debug register commands share the register and CSR ports
  cor_dbg_access #(
      .NUM_LANES (NUM_LANES),
      .NUM_GPR_WR(NUM_GPR_WR),
      .NUM_MAC   (NUM_MAC)
  ) u_dbg_access (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cmd_valid_i     (dbg_cmd_valid_i),
      .cmd_i           (dbg_cmd_i),
      .halted_i        (dbg_halted_i),
      .cmd_done_o      (dbg_cmd_done_o),
      .cmd_error_o     (dbg_cmd_error_o),
      .cmd_rdata_o     (dbg_cmd_rdata_o),
      .restart_o       (dbg_restart_o),
      .gpr_raddr_i     (gpr_raddr),
      .gpr_wr_i        (gpr_wr_i),
      .acc_raddr_i     (acc_raddr),
      .acc_wr_i        (acc_wr_i),
      .csr_raddr_i     (csr_rd.addr),
      .csr_rd_i        (csr_rd.rd),
      .csr_will_write_i(csr_rd.will_write),
      .csr_debug_i     (csr_rd.debug),
      .csr_we_i        (csr_wr_i.we),
      .csr_waddr_i     (csr_wr_i.addr),
      .csr_wdata_i     (csr_wr_i.data),
      .gpr_raddr_o     (gpr_raddr_port),
      .gpr_wr_o        (gpr_wr_port),
      .acc_raddr_o     (acc_raddr_port),
      .acc_wr_o        (acc_wr_port),
      .csr_raddr_o     (csr_raddr_port),
      .csr_rd_o        (csr_rd_port),
      .csr_will_write_o(csr_will_write_port),
      .csr_debug_o     (csr_debug_port),
      .csr_we_o        (csr_we_port),
      .csr_waddr_o     (csr_waddr_port),
      .csr_wdata_o     (csr_wdata_port),
      .gpr_rdata_i     (gpr_rdata[0]),
      .acc_rdata_i     (acc_rdata[0]),
      .csr_rdata_i     (csr_rdata),
      .csr_illegal_i   (csr_illegal_i)
  );

  assign csr_rd_o = '{
          rd: csr_rd_port,
          addr: csr_raddr_port,
          will_write: csr_will_write_port,
          debug: csr_debug_port
      };
  assign csr_wr_o = '{we: csr_we_port, addr: csr_waddr_port, data: csr_wdata_port};

  // Lanes
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    localparam logic ShadowSide = lane >= NUM_PAIRS;
    localparam int unsigned Port = ShadowSide ? lane - NUM_PAIRS : lane;
    localparam int unsigned Peer = ShadowSide ? lane - NUM_PAIRS : lane + NUM_PAIRS;

    mem_rsp_t lane_rsp;
    logic lane_mpu_deny;

    if (MEM_LANES[lane] && ShadowSide) begin : g_shadow_rsp
      assign lane_rsp = mem_shadow_rsp_i[Port];
    end else if (MEM_LANES[lane]) begin : g_rsp
      assign lane_rsp = mem_rsp_i[Port];
    end else begin : g_no_rsp
      assign lane_rsp = '0;
    end

    // Each memory lane has its own MPU port, so the pair compares the two verdicts
    if (MEM_LANES[lane]) begin : g_mpu
      localparam int unsigned MpuPort = ShadowSide ? NUM_MEM + Port : Port;

      assign mpu_base_o[MpuPort] = ex1_a[lane];
      assign mpu_offset_o[MpuPort] = ex1_rec_o[lane].dec.imm;
      assign mpu_store_o[MpuPort] = lane_mem_req[lane].store;
      assign lane_mpu_deny = mpu_deny_i[MpuPort];
    end else begin : g_no_mpu
      assign lane_mpu_deny = 1'b0;
    end

    cor_lane #(
        .LANE        (lane),
        .HAS_MAC     (MAC_LANES[lane]),
        .HAS_MEM_PATH(MEM_LANES[lane]),
        .NUM_SLOTS   (NUM_SLOTS),
        .NUM_PAIRS   (NUM_PAIRS),
        .ITCM_BYTES  (ITCM_BYTES),
        .DTCM_BYTES  (DTCM_BYTES)
    ) u_lane (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .ex1_rec_i        (ex1_rec_o[lane]),
        .ex1_a_i          (ex1_a[lane]),
        .ex1_b_i          (ex1_b[lane]),
        .ex1_acc_i        (ex1_acc[lane]),
        .ex1_ecc_err_i    (ex1_ecc_err[lane] || ex1_rec_o[lane].ifetch_ecc),
        .ex1_gpr_fatal_i  (ex1_gpr_fatal[lane]),
        .ex1_acc_fatal_i  (ex1_acc_fatal[lane]),
        .ex1_br_i         (ex1_br[lane]),
        .hold_ex1_i       (hold_ex1_i),
        .kill_ex1_i       (kill_ex1_i),
        .hold_ex2_i       (hold_ex2_i),
        .kill_ex2_i       (kill_ex2_i),
        .hold_ck_i        (hold_ck_i),
        .kill_ck_i        (kill_ck_i),
        .br_valid_o       (br_valid_o[lane]),
        .br_taken_o       (br_taken_o[lane]),
        .br_target_o      (br_target_o[lane]),
        .br_agrees_o      (br_agrees_o[lane]),
        .mem_req_o        (lane_mem_req[lane]),
        .csr_raddr_o      (lane_csr_raddr[lane]),
        .csr_rd_o         (lane_csr_rd[lane]),
        .csr_will_write_o (lane_csr_will_write[lane]),
        .ex2_acc_re_o     (ex2_acc_read[lane]),
        .ex2_acc_o        (ex2_acc_index[lane]),
        .csr_rdata_i      (csr_rdata),
        .csr_illegal_i    (csr_illegal_i),
        .mpu_deny_i       (lane_mpu_deny),
        .div_block_i      (div_block_i),
        .withhold_i       (withhold_i),
        .div_a_check_i    (gpr_rcheck[2*lane]),
        .div_b_check_i    (gpr_rcheck[2*lane+1]),
        .div_peer_i       (div_peer[Peer]),
        .div_peer_o       (div_peer[lane]),
        .div_discard_i    (faulty_pairs_i[Port]),
        .div_entry_i      (entry_i),
        .div_ex2_o        (div_ex2_o[lane]),
        .div_wait_o       (div_wait_o[lane]),
        .div_exc_o        (div_exc_o[lane]),
        .ex1_exc_o        (ex1_exc[lane]),
        .div_skip_i       (div_skip[lane] || retry_skip_q[lane]),
        .div_cut_i        (div_cut[lane]),
        .mem_rsp_i        (lane_rsp),
        .mem_wait_i       (mem_wait_i),
        .ex2_acc_base_o   (ex2_acc_base[lane]),
        .ex2_acc_i        (ex2_acc[lane]),
        .ex2_fwd_o        (ex2_fwd[lane]),
        .ex2_acc_fwd_o    (ex2_acc_fwd[lane]),
        .ex2_rd_last_o    (ex2_rd_last[lane]),
        .ex2_acc_last_o   (ex2_acc_last[lane]),
        .ck_fwd_o         (ck_fwd[lane]),
        .ck_acc_fwd_o     (ck_acc_fwd[lane]),
        .ck_rd_last_o     (ck_rd_last[lane]),
        .ck_acc_last_o    (ck_acc_last[lane]),
        .ck_rec_o         (ck_rec_o[lane])
    );

    // Select the EX2 accumulate operand from the groups now in EX2 and CK
    // When the EX1 group moves on, the EX2 group moves to CK and the CK group to WB, so the
    // selects name the lane whose result will sit there. A CK writer beats a WB writer. While
    // the group waits in EX2 the lane keeps the selected value as its base, because CK empties
    // behind the hold and no new writer can reach CK or WB.
    if (MAC_LANES[lane]) begin : g_ex2_acc
      logic [NUM_LANES-1:0] acc_ck_d;
      logic [NUM_LANES-1:0] acc_wb_d;
      logic [NUM_LANES-1:0] acc_ck_q;
      logic [NUM_LANES-1:0] acc_wb_q;
      logic                 acc_base_q;

      always_comb begin
        for (int src = 0; src < NUM_LANES; src++) begin
          acc_ck_d[src] = bypass_acc_writer(ex2_acc_fwd[src], ex2_acc_last[src],
                                            ex1_rec_o[lane].dec.acc, ShadowSide);
          acc_wb_d[src] = bypass_acc_writer(ck_acc_fwd[src], ck_acc_last[src],
                                            ex1_rec_o[lane].dec.acc, ShadowSide);
        end
        if (|acc_ck_d) begin
          acc_wb_d = '0;
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          acc_ck_q <= '0;
          acc_wb_q <= '0;
          acc_base_q <= 1'b1;
        end else if (!hold_ex2_i) begin
          acc_ck_q <= acc_ck_d;
          acc_wb_q <= acc_wb_d;
          acc_base_q <= !(|acc_ck_d) && !(|acc_wb_d);
        end else begin
          acc_ck_q <= '0;
          acc_wb_q <= '0;
          acc_base_q <= 1'b1;
        end
      end

      // Take the operand as an AND-OR of registered results
      always_comb begin
        ex2_acc[lane] = acc_base_q ? ex2_acc_base[lane] : '0;
        for (int src = 0; src < NUM_LANES; src++) begin
          ex2_acc[lane] = ex2_acc[lane] | ({64{acc_ck_q[src]}} & ck_acc_fwd[src].data)
                          | ({64{acc_wb_q[src]}} & wb_acc_fwd_i[src].data);
        end
      end

      `COR_ASSERT(ex2_acc_select_one_hot, $onehot({acc_base_q, acc_ck_q, acc_wb_q}))

`ifndef SYNTHESIS
      // Check the selects against a pick by slot over the same sources
      dword_t acc_ref;

      cor_acc_pick #(
          .NUM_LANES(NUM_LANES),
          .NUM_SRC  (2)
      ) u_ex2_acc_ref (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .acc_i        (ex2_acc_index[lane]),
          .shadow_side_i(ShadowSide),
          .views_i      ({wb_acc_fwd_i, ck_acc_fwd}),
          .fallback_i   (ex2_acc_base[lane]),
          .data_o       (acc_ref),
          .hit_o        ()
      );

      // Leave out a lane that an exception of its own group or of a group ahead flushes. Only
      // there can it read an earlier group of its own bundle, which the marks leave out.
      logic acc_flushed;

      always_comb begin
        acc_flushed = ck_group_exc || kill_ex2_i;
        for (int other = 0; other < NUM_LANES; other++) begin
          if (div_exc_o[other] && ex2_fwd[other].slot < ex2_fwd[lane].slot) begin
            acc_flushed = 1'b1;
          end
        end
      end

      `COR_ASSERT(ex2_acc_select_matches_pick,
                  ex2_acc_fwd[lane].valid && ex2_acc_fwd[lane].role != ROLE_IDLE
                  && ex2_acc_read[lane] && !acc_flushed |-> ex2_acc[lane] == acc_ref)
`endif
    end else begin : g_no_ex2_acc
      assign ex2_acc[lane] = '0;
    end

    assign ex2_valid_o[lane] = ex2_fwd[lane].valid;
  end

  assign ex1_fall_agrees_o = ex1_br[0].fall_agrees;

  // Memory requests come from the main lanes of the memory slots
  for (genvar port = 0; port < NUM_MEM; port++) begin : g_mem
    always_comb begin
      mem_req_o[port] = lane_mem_req[port];
      mem_req_o[port].valid = lane_mem_req[port].valid && ex1_rec_o[port].valid
                              && ex1_rec_o[port].role == ROLE_MAIN;
    end

    // Shadow lanes take their own load path
    always_comb begin
      mem_shadow_req_o[port] = lane_mem_req[port+NUM_PAIRS];
      mem_shadow_req_o[port].valid = lane_mem_req[port+NUM_PAIRS].valid
          && ex1_rec_o[port+NUM_PAIRS].valid && ex1_rec_o[port+NUM_PAIRS].role == ROLE_SHADOW;
    end
  end

  // Skip the divides behind an older slot's memory retry
  // A window load behind a window store of its own group, and a device load behind another
  // access of its group, leave EX2 with the retry cause, and the group resumes at the load's
  // slot. A later slot's divide will not commit in this pass, so its group does not wait for it,
  // as behind an exception. The retry follows from the EX1 requests alone and is registered as
  // the group enters EX2.
  logic [NUM_MEM-1:0] retry_ahead;
  logic [NUM_MEM-1:0] window_ahead;
  logic [NUM_MEM-1:0] window_fault_ahead;
  logic [NUM_LANES-1:0] retry_skip_d;

  always_comb begin
    for (int port = 0; port < NUM_MEM; port++) begin
      retry_ahead[port] = 1'b0;
      for (int older = 0; older < NUM_MEM; older++) begin
        if (mem_req_o[port].valid && mem_req_o[port].load && mem_req_o[older].valid
            && mem_req_o[older].slot < mem_req_o[port].slot) begin
          if (addr_region(mem_req_o[port].addr) == REGION_LRW
              && addr_region(mem_req_o[older].addr) == REGION_LRW && mem_req_o[older].store) begin
            retry_ahead[port] = 1'b1;
          end
          if (addr_region(mem_req_o[port].addr) == REGION_DEVICE
              && (mem_req_o[older].load || mem_req_o[older].store)) begin
            retry_ahead[port] = 1'b1;
          end
        end
      end
      window_ahead[port] = mem_req_o[port].valid && !retry_ahead[port]
                           && addr_region(mem_req_o[port].addr) == REGION_LRW;
      window_fault_ahead[port] = window_ahead[port]
          && window_refused(mem_req_o[port].addr[REG_ADDR_W-1:0], mem_req_o[port].store);
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      retry_skip_d[lane] = 1'b0;
      for (int port = 0; port < NUM_MEM; port++) begin
        if (retry_ahead[port] && mem_req_o[port].slot < ex1_rec_o[lane].slot) begin
          retry_skip_d[lane] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_skip_q <= '0;
      ex2_flush_o  <= 1'b0;
    end else if (kill_ex2_i) begin
      retry_skip_q <= '0;
      ex2_flush_o  <= 1'b0;
    end else if (!hold_ex2_i) begin
      retry_skip_q <= (hold_ex1_i || kill_ex1_i) ? '0 : retry_skip_d;
      ex2_flush_o  <= !hold_ex1_i && !kill_ex1_i && (|retry_ahead || |window_fault_ahead);
    end
  end

  // Describe the EX1 and EX2 groups to the device port
  always_comb begin
    ex1_group_ecc_o = 1'b0;
    ex2_exc_slots_o = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (ex1_rec_o[lane].valid && ex1_rec_o[lane].role != ROLE_IDLE
          && (ex1_ecc_err[lane] || ex1_gpr_fatal[lane] || ex1_acc_fatal[lane]
              || ex1_rec_o[lane].ifetch_ecc)) begin
        ex1_group_ecc_o = 1'b1;
      end
      if (div_exc_o[lane] && ex2_fwd[lane].role == ROLE_MAIN) begin
        ex2_exc_slots_o[ex2_fwd[lane].slot] = 1'b1;
      end
    end
    for (int port = 0; port < NUM_MEM; port++) begin
      mem_pc_o[port] = ex1_rec_o[port].grp.bundle_pc | word_t'({lane_mem_req[port].slot, 2'b00});
    end
  end

  // Skip the divides of an EX2 group behind an older slot's exception
  // The skip is decided as the group enters EX2 and held in a register per lane, because it
  // feeds the divide wait and with it every pipeline hold. A group with an ECC flag is withheld
  // anyway, and its exception may come from the flipped word itself, so its divides run and
  // keep their results for the replay. A window access fault is raised in EX2 from the
  // registers' answer, so the skip takes it from the EX1 copy of their decode.
  logic [NUM_LANES-1:0] skip_d;
  logic [NUM_LANES-1:0] skip_q;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      skip_d[lane] = 1'b0;
      for (int other = 0; other < NUM_LANES; other++) begin
        if (ex1_exc[other] && ex1_rec_o[other].slot < ex1_rec_o[lane].slot && !ex1_group_ecc_o)
        begin
          skip_d[lane] = 1'b1;
        end
      end
      for (int port = 0; port < NUM_MEM; port++) begin
        if (window_fault_ahead[port] && mem_req_o[port].slot < ex1_rec_o[lane].slot
            && !ex1_group_ecc_o) begin
          skip_d[lane] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_q <= '0;
    end else if (kill_ex2_i) begin
      skip_q <= '0;
    end else if (!hold_ex2_i) begin
      skip_q <= (hold_ex1_i || kill_ex1_i) ? '0 : skip_d;
    end
  end

  assign div_skip = skip_q;

  // Skip the divides behind a device load that ends its pass in EX2
  // Keep each lane's cut from the cycle in which the lane captures its load data, so that the
  // wait follows the captured response and depends on registers alone after that cycle. The
  // copies are per lane, so that a flip of one leaves its partner waiting.
  logic [NUM_MEM-1:0][NUM_LANES-1:0] older_q;
  logic [NUM_LANES-1:0] cut_live;
  logic [NUM_LANES-1:0] cut_taken_q;
  logic [NUM_LANES-1:0] cut_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else if (kill_ex2_i) begin
      older_q <= '0;
    end else if (!hold_ex2_i) begin
      for (int port = 0; port < NUM_MEM; port++) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          older_q[port][lane] <= !hold_ex1_i && !kill_ex1_i && mem_req_o[port].valid
                                 && mem_req_o[port].slot < ex1_rec_o[lane].slot;
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      cut_live[lane] = 1'b0;
      for (int port = 0; port < NUM_MEM; port++) begin
        cut_live[lane] = cut_live[lane] || (mem_cut_i[port] && older_q[port][lane]);
      end
    end
  end

  // Mark the lanes that took their load data, as the lanes' own capture does
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_taken_q <= '0;
    end else if (kill_ex2_i || !hold_ex2_i) begin
      cut_taken_q <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (ex2_fwd[lane].valid && !mem_wait_i) begin
          cut_taken_q[lane] <= 1'b1;
        end
      end
    end
  end

  // Load the kept cut until the capture
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_q <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (!cut_taken_q[lane]) begin
          cut_q[lane] <= cut_live[lane];
        end
      end
    end
  end

  assign div_cut = (cut_taken_q & cut_q) | (~cut_taken_q & cut_live);

`ifndef SYNTHESIS
  logic [NUM_LANES-1:0] skip_ref;
  logic                 skip_ecc_q;
  logic [NUM_MEM-1:0]   window_q;
  logic [NUM_MEM-1:0]   window_fault_q;
  slot_t [NUM_MEM-1:0]  window_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_ecc_q <= 1'b0;
      window_q <= '0;
      window_fault_q <= '0;
      window_slot_q <= '0;
    end else if (kill_ex2_i) begin
      window_q <= '0;
      window_fault_q <= '0;
    end else if (!hold_ex2_i) begin
      skip_ecc_q <= ex1_group_ecc_o;
      window_q <= (hold_ex1_i || kill_ex1_i) ? '0 : window_ahead;
      window_fault_q <= (hold_ex1_i || kill_ex1_i) ? '0 : window_fault_ahead;
      for (int port = 0; port < NUM_MEM; port++) begin
        window_slot_q[port] <= mem_req_o[port].slot;
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      skip_ref[lane] = 1'b0;
      for (int other = 0; other < NUM_LANES; other++) begin
        if (div_exc_o[other] && ex2_fwd[other].slot < ex2_fwd[lane].slot && !skip_ecc_q) begin
          skip_ref[lane] = 1'b1;
        end
      end
      for (int port = 0; port < NUM_MEM; port++) begin
        if (window_fault_q[port] && window_slot_q[port] < ex2_fwd[lane].slot && !skip_ecc_q) begin
          skip_ref[lane] = 1'b1;
        end
      end
    end
  end

  // Hold the EX1 copy of the window decode to the registers' own answer
  for (genvar port = 0; port < NUM_MEM; port++) begin : g_window_check
    `COR_ASSERT(window_fault_copy_exact,
                window_q[port] && !hold_ex2_i && !kill_ex2_i
                |-> mem_rsp_i[port].exc_valid == window_fault_q[port])
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_skip_check
    `COR_ASSERT(skip_register_matches, div_ex2_o[lane] |-> skip_q[lane] == skip_ref[lane])
  end

  // Check that a divide left by a cut reaches CK behind an older slot that takes an exception
  logic [NUM_LANES-1:0] ck_exc_older;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      ck_exc_older[lane] = 1'b0;
      for (int other = 0; other < NUM_LANES; other++) begin
        if (ck_rec_o[other].valid && ck_rec_o[other].role != ROLE_IDLE
            && ck_rec_o[other].exc_valid && ck_rec_o[other].slot < ck_rec_o[lane].slot) begin
          ck_exc_older[lane] = 1'b1;
        end
      end
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_cut_check
    `COR_ASSERT(cut_meets_exception,
                div_cut[lane] && div_ex2_o[lane] && ex2_fwd[lane].valid && !hold_ex2_i
                && !kill_ex2_i && !hold_ck_i && !kill_ck_i |=> ck_exc_older[lane])
    `COR_ASSERT(cut_kept_after_capture,
                cut_taken_q[lane] && $past(cut_taken_q[lane]) |-> $stable(cut_q[lane]))
  end
`endif

  // CSR read port serves the system operation of the EX1 group
  always_comb begin
    csr_rd = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (ex1_rec_o[lane].valid && ex1_rec_o[lane].role == ROLE_MAIN && lane_csr_rd[lane]) begin
        csr_rd.addr = lane_csr_raddr[lane];
        csr_rd.rd = 1'b1;
        csr_rd.will_write = lane_csr_will_write[lane];
      end
    end
  end

  // Count the earlier operations of the reading bundle into a read of minstret. A serialized
  // bundle runs alone, so the groups in EX2, CK and WB are its own earlier groups. A re-paired
  // bundle can have three or four groups.
  logic [$clog2(MAX_SLOTS+1)-1:0] csr_earlier_ops;
  slot_t csr_slot;

  always_comb begin
    csr_slot = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (ex1_rec_o[lane].valid && ex1_rec_o[lane].role == ROLE_MAIN && lane_csr_rd[lane]) begin
        csr_slot = ex1_rec_o[lane].slot;
      end
    end
    csr_earlier_ops = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (ex1_rec_o[lane].valid && ex1_rec_o[lane].role == ROLE_MAIN
          && ex1_rec_o[lane].slot < csr_slot) begin
        csr_earlier_ops = csr_earlier_ops + 1'b1;
      end
      if (ex2_fwd[lane].valid && ex2_fwd[lane].role == ROLE_MAIN) begin
        csr_earlier_ops = csr_earlier_ops + 1'b1;
      end
      if (ck_fwd[lane].valid && ck_fwd[lane].role == ROLE_MAIN && ck_fwd[lane].slot < csr_slot) begin
        csr_earlier_ops = csr_earlier_ops + 1'b1;
      end
      if (wb_fwd_i[lane].valid && wb_fwd_i[lane].role == ROLE_MAIN && wb_fwd_i[lane].slot < csr_slot)
      begin
        csr_earlier_ops = csr_earlier_ops + 1'b1;
      end
    end
  end

  // Carry the same sum into a read of minstreth
  logic [XLEN:0] minstret_sum;

  assign minstret_sum = {1'b0, minstret_low_i} + (XLEN + 1)'(csr_earlier_ops);

  always_comb begin
    unique case (csr_rd.addr)
      CSR_MINSTRET: csr_rdata = csr_rdata_i + word_t'(csr_earlier_ops);
      CSR_MINSTRETH: csr_rdata = csr_rdata_i + word_t'(minstret_sum[XLEN]);
      default: csr_rdata = csr_rdata_i;
    endcase
  end

  `COR_ASSERT(divide_wait_has_engine, div_wait_o != '0 |-> div_ex2_o != '0)

`ifndef SYNTHESIS
  logic retry_seen;

  always_comb begin
    retry_seen = 1'b0;
    for (int port = 0; port < NUM_MEM; port++) begin
      retry_seen = retry_seen || (mem_rsp_i[port].exc_valid
                                  && mem_rsp_i[port].exc_cause == EXC_DEVICE_RETRY);
    end
  end

  `COR_ASSERT(retry_skip_meets_retry, |(retry_skip_q & div_ex2_o) && !hold_ex2_i |-> retry_seen)
  `COR_ASSERT(flush_flag_meets_exception,
              ex2_flush_o && !hold_ex2_i && !kill_ex2_i |-> retry_seen || |window_fault_q)
`endif

endmodule
