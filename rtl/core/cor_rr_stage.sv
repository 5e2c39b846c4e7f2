// Register read, bypass and EX1 register

`include "cor_assert.svh"

module cor_rr_stage
  import cor_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned NUM_PAIRS = 4,
    parameter logic [NUM_LANES-1:0] MAC_LANES = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // RR group from decode, and the slots of the group in D with their source registers
    input lane_rec_t [NUM_LANES-1:0] rr_i,
    input src_regs_t [MAX_SLOTS-1:0] d_slot_src_i,
    input slot_t     [NUM_LANES-1:0] d_slot_i,
    input logic                      hold_rr_i,
    input logic                      kill_rr_i,

    // GPR read ports, two per lane
    output reg_t  [2*NUM_LANES-1:0] gpr_raddr_o,
    input  word_t [2*NUM_LANES-1:0] gpr_rdata_i,
    input  logic  [2*NUM_LANES-1:0] gpr_rerr_i,
    input  logic  [2*NUM_LANES-1:0] gpr_rfatal_i,
    output logic  [2*NUM_LANES-1:0] gpr_rtaken_o,

    // Accumulator read port, one per lane, read only on the multiply lanes
    output acc_t   [NUM_LANES-1:0] acc_raddr_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dword_t [NUM_LANES-1:0] acc_rdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic   [NUM_LANES-1:0] acc_rerr_i,
    input  logic   [NUM_LANES-1:0] acc_rfatal_i,
    output logic   [NUM_LANES-1:0] acc_rtaken_o,

    // Bypass views, with the last-writer marks of the EX2 and CK groups
    input fwd_t     [NUM_LANES-1:0] ex2_fwd_i,
    input acc_fwd_t [NUM_LANES-1:0] ex2_acc_fwd_i,
    input logic     [NUM_LANES-1:0] ex2_rd_last_i,
    input logic     [NUM_LANES-1:0] ex2_acc_last_i,
    input fwd_t     [NUM_LANES-1:0] ck_fwd_i,
    input logic     [NUM_LANES-1:0] ck_rd_last_i,
    input logic     [NUM_LANES-1:0] ck_acc_last_i,
    input fwd_t     [NUM_LANES-1:0] wb_fwd_i,
    input acc_fwd_t [NUM_LANES-1:0] ck_acc_fwd_i,
    input acc_fwd_t [NUM_LANES-1:0] wb_acc_fwd_i,

    // EX1 register control
    input logic hold_ex1_i,
    input logic kill_ex1_i,
    // Only the operand checks read it
    /* verilator lint_off UNUSEDSIGNAL */
    input logic ahead_exc_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // EX1 group toward the lanes
    output lane_rec_t [NUM_LANES-1:0] ex1_rec_o,
    output br_pre_t   [NUM_LANES-1:0] ex1_br_o,
    output word_t     [NUM_LANES-1:0] ex1_a_o,
    output word_t     [NUM_LANES-1:0] ex1_b_o,
    output dword_t    [NUM_LANES-1:0] ex1_acc_o,
    output logic      [NUM_LANES-1:0] ex1_ecc_err_o,
    output logic      [NUM_LANES-1:0] ex1_gpr_fatal_o,
    output logic      [NUM_LANES-1:0] ex1_acc_fatal_o,
    output logic                      ex1_new_o
);

  lane_rec_t [NUM_LANES-1:0] ex1_rec_q;
  // The valid bits of the data copy are replaced by their own register
  /* verilator lint_off UNUSEDSIGNAL */
  lane_rec_t [NUM_LANES-1:0] ex1_data_q;
  /* verilator lint_on UNUSEDSIGNAL */
  br_pre_t [NUM_LANES-1:0] br_q;
  word_t [NUM_LANES-1:0] a_q;
  word_t [NUM_LANES-1:0] b_q;
  /* verilator lint_off UNUSEDSIGNAL */
  dword_t [NUM_LANES-1:0] acc_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_LANES-1:0] ecc_err_q;
  logic [NUM_LANES-1:0] gpr_fatal_q;
  logic [NUM_LANES-1:0] acc_fatal_q;
  logic ex1_new_q;

  word_t [NUM_LANES-1:0] rr_a;
  word_t [NUM_LANES-1:0] rr_b;
  dword_t [NUM_LANES-1:0] rr_acc;
  logic [NUM_LANES-1:0] a_from_file;
  logic [NUM_LANES-1:0] b_from_file;
  logic [NUM_LANES-1:0] acc_from_file;
  logic [NUM_LANES-1:0] rr_ecc_err;
  logic [NUM_LANES-1:0] rr_gpr_fatal;
  logic [NUM_LANES-1:0] rr_acc_fatal;
  logic rr_taken;

  // RR operand selects of each side and slot, and of each lane, one bit per source lane
  logic [1:0][MAX_SLOTS-1:0][NUM_LANES-1:0] slot_a_ck;
  logic [1:0][MAX_SLOTS-1:0][NUM_LANES-1:0] slot_a_wb;
  logic [1:0][MAX_SLOTS-1:0][NUM_LANES-1:0] slot_b_ck;
  logic [1:0][MAX_SLOTS-1:0][NUM_LANES-1:0] slot_b_wb;
  logic [1:0][MAX_SLOTS-1:0][NUM_LANES-1:0] slot_acc_ck;
  logic [1:0][MAX_SLOTS-1:0][NUM_LANES-1:0] slot_acc_wb;
  logic [1:0][MAX_SLOTS-1:0] slot_a_file;
  logic [1:0][MAX_SLOTS-1:0] slot_b_file;
  logic [1:0][MAX_SLOTS-1:0] slot_acc_file;
  logic [NUM_LANES-1:0] rr_a_file_d;
  logic [NUM_LANES-1:0] rr_b_file_d;
  logic [NUM_LANES-1:0] rr_acc_file_d;
  logic [NUM_LANES-1:0][NUM_LANES-1:0] rr_a_ck_d;
  logic [NUM_LANES-1:0][NUM_LANES-1:0] rr_a_wb_d;
  logic [NUM_LANES-1:0][NUM_LANES-1:0] rr_b_ck_d;
  logic [NUM_LANES-1:0][NUM_LANES-1:0] rr_b_wb_d;
  logic [NUM_LANES-1:0][NUM_LANES-1:0] rr_acc_ck_d;
  logic [NUM_LANES-1:0][NUM_LANES-1:0] rr_acc_wb_d;
  logic [NUM_LANES-1:0][NUM_LANES-1:0] rr_a_ck_q;
  logic [NUM_LANES-1:0][NUM_LANES-1:0] rr_a_wb_q;
  logic [NUM_LANES-1:0][NUM_LANES-1:0] rr_b_ck_q;
  logic [NUM_LANES-1:0][NUM_LANES-1:0] rr_b_wb_q;
  logic [NUM_LANES-1:0][NUM_LANES-1:0] rr_acc_ck_q;
  logic [NUM_LANES-1:0][NUM_LANES-1:0] rr_acc_wb_q;
  logic [NUM_LANES-1:0] rr_a_file_q;
  logic [NUM_LANES-1:0] rr_b_file_q;
  logic [NUM_LANES-1:0] rr_acc_file_q;

  word_t [NUM_LANES-1:0] ex1_a;
  word_t [NUM_LANES-1:0] ex1_b;
  dword_t [NUM_LANES-1:0] ex1_acc;

  // EX1 operand selects, one bit per source lane, decided in RR
  logic [NUM_LANES-1:0][NUM_LANES-1:0] a_ex2_d;
  logic [NUM_LANES-1:0][NUM_LANES-1:0] a_ck_d;
  logic [NUM_LANES-1:0][NUM_LANES-1:0] b_ex2_d;
  logic [NUM_LANES-1:0][NUM_LANES-1:0] b_ck_d;
  logic [NUM_LANES-1:0][NUM_LANES-1:0] acc_ck_d;
  logic [NUM_LANES-1:0][NUM_LANES-1:0] a_ex2_q;
  logic [NUM_LANES-1:0][NUM_LANES-1:0] a_ck_q;
  logic [NUM_LANES-1:0][NUM_LANES-1:0] b_ex2_q;
  logic [NUM_LANES-1:0][NUM_LANES-1:0] b_ck_q;
  logic [NUM_LANES-1:0][NUM_LANES-1:0] acc_ck_q;
  logic [NUM_LANES-1:0] a_keep_q;
  logic [NUM_LANES-1:0] b_keep_q;
  logic [NUM_LANES-1:0] acc_keep_q;
  logic [NUM_LANES-1:0] ex2_ready;

  // Move the RR group into EX1 this cycle
  assign rr_taken  = !kill_rr_i && !kill_ex1_i && !hold_ex1_i;

  // Select the RR operands of each slot in D from the groups now in EX2 and CK
  // When the D group moves on, the EX2 group moves to CK and the CK group to WB, so the
  // selects name the lane whose result will sit there, and a CK writer beats a WB writer.
  // Each side compares every slot before the steering has placed the slots on the lanes, and
  // a lane then takes the selects of its own slot.
  always_comb begin
    for (int side = 0; side < 2; side++) begin
      for (int slot = 0; slot < MAX_SLOTS; slot++) begin
        for (int src = 0; src < NUM_LANES; src++) begin
          slot_a_ck[side][slot][src] = bypass_gpr_writer(ex2_fwd_i[src], ex2_rd_last_i[src],
              d_slot_src_i[slot].rs1, side[0]);
          slot_b_ck[side][slot][src] = bypass_gpr_writer(ex2_fwd_i[src], ex2_rd_last_i[src],
              d_slot_src_i[slot].rs2, side[0]);
          slot_a_wb[side][slot][src] = bypass_gpr_writer(ck_fwd_i[src], ck_rd_last_i[src],
              d_slot_src_i[slot].rs1, side[0]);
          slot_b_wb[side][slot][src] = bypass_gpr_writer(ck_fwd_i[src], ck_rd_last_i[src],
              d_slot_src_i[slot].rs2, side[0]);
          slot_acc_ck[side][slot][src] = bypass_acc_writer(ex2_acc_fwd_i[src],
              ex2_acc_last_i[src], d_slot_src_i[slot].acc, side[0]);
          slot_acc_wb[side][slot][src] = bypass_acc_writer(ck_acc_fwd_i[src],
              ck_acc_last_i[src], d_slot_src_i[slot].acc, side[0]);
        end
        if (|slot_a_ck[side][slot]) begin
          slot_a_wb[side][slot] = '0;
        end
        if (|slot_b_ck[side][slot]) begin
          slot_b_wb[side][slot] = '0;
        end
        if (|slot_acc_ck[side][slot]) begin
          slot_acc_wb[side][slot] = '0;
        end
        slot_a_file[side][slot] = !(|slot_a_ck[side][slot]) && !(|slot_a_wb[side][slot]);
        slot_b_file[side][slot] = !(|slot_b_ck[side][slot]) && !(|slot_b_wb[side][slot]);
        slot_acc_file[side][slot] = !(|slot_acc_ck[side][slot]) && !(|slot_acc_wb[side][slot]);
      end
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    localparam logic ShadowSide = lane >= NUM_PAIRS;

    // Read the register file
    assign gpr_raddr_o[2*lane] = rr_i[lane].dec.rs1;
    assign gpr_raddr_o[2*lane+1] = rr_i[lane].dec.rs2;
    assign acc_raddr_o[lane] = rr_i[lane].dec.acc;

    // Take the RR selects of the lane's slot
    assign rr_a_ck_d[lane] = slot_a_ck[ShadowSide][d_slot_i[lane]];
    assign rr_a_wb_d[lane] = slot_a_wb[ShadowSide][d_slot_i[lane]];
    assign rr_b_ck_d[lane] = slot_b_ck[ShadowSide][d_slot_i[lane]];
    assign rr_b_wb_d[lane] = slot_b_wb[ShadowSide][d_slot_i[lane]];
    assign rr_a_file_d[lane] = slot_a_file[ShadowSide][d_slot_i[lane]];
    assign rr_b_file_d[lane] = slot_b_file[ShadowSide][d_slot_i[lane]];

    // Take the RR operands as an AND-OR of the file read and registered results
    always_comb begin
      rr_a[lane] = rr_a_file_q[lane] ? gpr_rdata_i[2*lane] : '0;
      rr_b[lane] = rr_b_file_q[lane] ? gpr_rdata_i[2*lane+1] : '0;
      for (int src = 0; src < NUM_LANES; src++) begin
        rr_a[lane] = rr_a[lane] | ({XLEN{rr_a_ck_q[lane][src]}} & ck_fwd_i[src].data)
                     | ({XLEN{rr_a_wb_q[lane][src]}} & wb_fwd_i[src].data);
        rr_b[lane] = rr_b[lane] | ({XLEN{rr_b_ck_q[lane][src]}} & ck_fwd_i[src].data)
                     | ({XLEN{rr_b_wb_q[lane][src]}} & wb_fwd_i[src].data);
      end
    end

    // Keep the file's flags only for operands that no bypass replaces, in RR or in EX1
    assign a_from_file[lane] = rr_i[lane].dec.rs1_re && rr_a_file_q[lane]
                               && !(|a_ex2_d[lane]) && !(|a_ck_d[lane]);
    assign b_from_file[lane] = rr_i[lane].dec.rs2_re && rr_b_file_q[lane]
                               && !(|b_ex2_d[lane]) && !(|b_ck_d[lane]);

    // Report the file reads that enter EX1
    // A read that EX1 or EX2 then bypasses may mark its entry too. The rewrite reads the entry
    // again, so it keeps a newer value, and the compares stay off the file's pending set.
    assign gpr_rtaken_o[2*lane] = rr_taken && rr_i[lane].valid && rr_i[lane].dec.rs1_re
                                  && rr_a_file_q[lane];
    assign gpr_rtaken_o[2*lane+1] = rr_taken && rr_i[lane].valid && rr_i[lane].dec.rs2_re
                                    && rr_b_file_q[lane];
    assign acc_rtaken_o[lane] = MAC_LANES[lane] && rr_taken && rr_i[lane].valid
                                && rr_i[lane].dec.acc_re && rr_acc_file_q[lane];

    // Flag read errors of operands that came from the files
    assign rr_ecc_err[lane] = (a_from_file[lane] && gpr_rerr_i[2*lane])
                              || (b_from_file[lane] && gpr_rerr_i[2*lane+1])
                              || (acc_from_file[lane] && acc_rerr_i[lane]);
    assign rr_gpr_fatal[lane] = (a_from_file[lane] && gpr_rfatal_i[2*lane])
                                || (b_from_file[lane] && gpr_rfatal_i[2*lane+1]);
    assign rr_acc_fatal[lane] = acc_from_file[lane] && acc_rfatal_i[lane];

    // Bypass the accumulator in RR
    if (MAC_LANES[lane]) begin : g_acc
      assign rr_acc_ck_d[lane] = slot_acc_ck[ShadowSide][d_slot_i[lane]];
      assign rr_acc_wb_d[lane] = slot_acc_wb[ShadowSide][d_slot_i[lane]];
      assign rr_acc_file_d[lane] = slot_acc_file[ShadowSide][d_slot_i[lane]];

      always_comb begin
        rr_acc[lane] = rr_acc_file_q[lane] ? acc_rdata_i[lane] : '0;
        for (int src = 0; src < NUM_LANES; src++) begin
          rr_acc[lane] = rr_acc[lane] | ({64{rr_acc_ck_q[lane][src]}} & ck_acc_fwd_i[src].data)
                         | ({64{rr_acc_wb_q[lane][src]}} & wb_acc_fwd_i[src].data);
        end
      end

      // Find an accumulator writer in the EX1 group, which EX2 takes from CK
      logic acc_ex1_hit;

      always_comb begin
        acc_ex1_hit = 1'b0;
        for (int src = 0; src < NUM_LANES; src++) begin
          if (ex1_rec_q[src].valid && ex1_rec_q[src].role != ROLE_IDLE
              && ex1_rec_q[src].dec.acc_we && ex1_rec_q[src].acc_last
              && ex1_rec_q[src].dec.acc == rr_i[lane].dec.acc
              && bypass_side(ShadowSide, ex1_rec_q[src].role, ex1_rec_q[src].checked)) begin
            acc_ex1_hit = 1'b1;
          end
        end
      end

      assign acc_from_file[lane] = rr_i[lane].dec.acc_re && rr_acc_file_q[lane]
                                   && !(|acc_ck_d[lane]) && !acc_ex1_hit;

      // Select the accumulator of the group now in EX2, which will be in CK
      always_comb begin
        for (int src = 0; src < NUM_LANES; src++) begin
          acc_ck_d[lane][src] = bypass_acc_writer(ex2_acc_fwd_i[src], ex2_acc_last_i[src],
              rr_i[lane].dec.acc, ShadowSide);
        end
      end

      always_comb begin
        ex1_acc[lane] = acc_keep_q[lane] ? acc_q[lane] : '0;
        for (int src = 0; src < NUM_LANES; src++) begin
          ex1_acc[lane] = ex1_acc[lane] | ({64{acc_ck_q[lane][src]}} & ck_acc_fwd_i[src].data);
        end
      end
    end else begin : g_no_acc
      assign rr_acc_ck_d[lane] = '0;
      assign rr_acc_wb_d[lane] = '0;
      assign rr_acc_file_d[lane] = 1'b1;
      assign rr_acc[lane] = '0;
      assign acc_from_file[lane] = 1'b0;
      assign acc_ck_d[lane] = '0;
      assign ex1_acc[lane] = '0;
    end

    // Select the EX1 operands from the groups now in EX1 and EX2
    // When the RR group moves, the EX1 group moves to EX2 and the EX2 group to CK, so the
    // selects name the lane whose result will sit there. Only the last writer of a register in
    // its bundle is marked, so a source stage has at most one candidate, and EX2 beats CK.
    always_comb begin
      for (int src = 0; src < NUM_LANES; src++) begin
        a_ex2_d[lane][src] = ex1_rec_q[src].valid && ex1_rec_q[src].role != ROLE_IDLE
                             && ex1_rec_q[src].dec.rd_we && ex1_rec_q[src].rd_last
                             && ex1_rec_q[src].dec.rd == rr_i[lane].dec.rs1
                             && rr_i[lane].dec.rs1 != '0
                             && bypass_side(ShadowSide, ex1_rec_q[src].role,
                                            ex1_rec_q[src].checked);
        b_ex2_d[lane][src] = ex1_rec_q[src].valid && ex1_rec_q[src].role != ROLE_IDLE
                             && ex1_rec_q[src].dec.rd_we && ex1_rec_q[src].rd_last
                             && ex1_rec_q[src].dec.rd == rr_i[lane].dec.rs2
                             && rr_i[lane].dec.rs2 != '0
                             && bypass_side(ShadowSide, ex1_rec_q[src].role,
                                            ex1_rec_q[src].checked);
        a_ck_d[lane][src] = bypass_gpr_writer(ex2_fwd_i[src], ex2_rd_last_i[src],
            rr_i[lane].dec.rs1, ShadowSide);
        b_ck_d[lane][src] = bypass_gpr_writer(ex2_fwd_i[src], ex2_rd_last_i[src],
            rr_i[lane].dec.rs2, ShadowSide);
      end
      if (|a_ex2_d[lane]) begin
        a_ck_d[lane] = '0;
      end
      if (|b_ex2_d[lane]) begin
        b_ck_d[lane] = '0;
      end
    end

    // Take the EX1 operands as an AND-OR of registered results
    always_comb begin
      ex1_a[lane] = a_keep_q[lane] ? a_q[lane] : '0;
      ex1_b[lane] = b_keep_q[lane] ? b_q[lane] : '0;
      for (int src = 0; src < NUM_LANES; src++) begin
        ex1_a[lane] = ex1_a[lane] | ({XLEN{a_ex2_q[lane][src]}} & ex2_fwd_i[src].data)
                      | ({XLEN{a_ck_q[lane][src]}} & ck_fwd_i[src].data);
        ex1_b[lane] = ex1_b[lane] | ({XLEN{b_ex2_q[lane][src]}} & ex2_fwd_i[src].data)
                      | ({XLEN{b_ck_q[lane][src]}} & ck_fwd_i[src].data);
      end
    end

    `COR_ASSERT(a_select_one_hot, $onehot({a_keep_q[lane], a_ex2_q[lane], a_ck_q[lane]}))
    `COR_ASSERT(b_select_one_hot, $onehot({b_keep_q[lane], b_ex2_q[lane], b_ck_q[lane]}))
    `COR_ASSERT(acc_select_one_hot, $onehot({acc_keep_q[lane], acc_ck_q[lane]}))
    `COR_ASSERT(no_stale_operand_a,
                !(ex1_rec_q[lane].valid && ex1_rec_q[lane].role != ROLE_IDLE
                  && ex1_rec_q[lane].dec.rs1_re && |(a_ex2_q[lane] & ~ex2_ready)))
    `COR_ASSERT(no_stale_operand_b,
                !(ex1_rec_q[lane].valid && ex1_rec_q[lane].role != ROLE_IDLE
                  && ex1_rec_q[lane].dec.rs2_re && |(b_ex2_q[lane] & ~ex2_ready)))

    `COR_ASSERT(rr_a_select_one_hot,
                $onehot({rr_a_file_q[lane], rr_a_ck_q[lane], rr_a_wb_q[lane]}))
    `COR_ASSERT(rr_b_select_one_hot,
                $onehot({rr_b_file_q[lane], rr_b_ck_q[lane], rr_b_wb_q[lane]}))
    `COR_ASSERT(rr_acc_select_one_hot,
                $onehot({rr_acc_file_q[lane], rr_acc_ck_q[lane], rr_acc_wb_q[lane]}))

`ifndef SYNTHESIS
    // Check the RR selects against a pick by slot over the same sources, where EX1 keeps the
    // RR value. A writer in CK or WB that the marks leave out has a marked writer later in its
    // bundle, which EX1 takes from EX2 or CK instead.
    word_t rr_ref_a;
    word_t rr_ref_b;
    logic  rr_checked;

    assign rr_checked = rr_i[lane].valid && rr_i[lane].role != ROLE_IDLE;

    cor_fwd_pick #(
        .NUM_LANES(NUM_LANES),
        .NUM_SRC  (2)
    ) u_rr_ref_a (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .reg_i        (rr_i[lane].dec.rs1),
        .shadow_side_i(ShadowSide),
        .views_i      ({wb_fwd_i, ck_fwd_i}),
        .fallback_i   (gpr_rdata_i[2*lane]),
        .data_o       (rr_ref_a),
        .hit_o        (),
        .stale_o      ()
    );

    cor_fwd_pick #(
        .NUM_LANES(NUM_LANES),
        .NUM_SRC  (2)
    ) u_rr_ref_b (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .reg_i        (rr_i[lane].dec.rs2),
        .shadow_side_i(ShadowSide),
        .views_i      ({wb_fwd_i, ck_fwd_i}),
        .fallback_i   (gpr_rdata_i[2*lane+1]),
        .data_o       (rr_ref_b),
        .hit_o        (),
        .stale_o      ()
    );

    `COR_ASSERT(rr_a_select_matches_pick,
                rr_checked && rr_i[lane].dec.rs1_re && !(|a_ex2_d[lane]) && !(|a_ck_d[lane])
                |-> rr_a[lane] == rr_ref_a)
    `COR_ASSERT(rr_b_select_matches_pick,
                rr_checked && rr_i[lane].dec.rs2_re && !(|b_ex2_d[lane]) && !(|b_ck_d[lane])
                |-> rr_b[lane] == rr_ref_b)

    if (MAC_LANES[lane]) begin : g_rr_ref_acc
      dword_t rr_ref_acc;

      cor_acc_pick #(
          .NUM_LANES(NUM_LANES),
          .NUM_SRC  (2)
      ) u_rr_ref_acc (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .acc_i        (rr_i[lane].dec.acc),
          .shadow_side_i(ShadowSide),
          .views_i      ({wb_acc_fwd_i, ck_acc_fwd_i}),
          .fallback_i   (acc_rdata_i[lane]),
          .data_o       (rr_ref_acc),
          .hit_o        ()
      );

      `COR_ASSERT(rr_acc_select_matches_pick,
                  rr_checked && rr_i[lane].dec.acc_re && !(|acc_ck_d[lane]) && !g_acc.acc_ex1_hit
                  |-> rr_acc[lane] == rr_ref_acc)
    end

    // Check the EX1 selects against a pick by slot over the same sources
    // The pick also sees the earlier groups of the lane's own bundle, which the marks leave out
    // on purpose. A lane can read such a writer only where its bundle breaks the register rule,
    // and then only the lowest offending slot carries the illegal flag. That flag lies in an
    // older slot of the group, in a group ahead, or is taken in WB, which kills EX1. Such a lane
    // never commits, so the check leaves it out.
    word_t ref_a;
    word_t ref_b;
    logic  ref_a_stale;
    logic  ref_b_stale;
    logic  flushed;

    always_comb begin
      flushed = ahead_exc_i || kill_ex1_i;
      for (int other = 0; other < NUM_LANES; other++) begin
        if (ex1_rec_q[other].valid && ex1_rec_q[other].role != ROLE_IDLE
            && ex1_rec_q[other].exc_valid && ex1_rec_q[other].slot < ex1_rec_q[lane].slot) begin
          flushed = 1'b1;
        end
      end
    end

    cor_fwd_pick #(
        .NUM_LANES(NUM_LANES),
        .NUM_SRC  (2)
    ) u_ref_a (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .reg_i        (ex1_rec_q[lane].dec.rs1),
        .shadow_side_i(ShadowSide),
        .views_i      ({ck_fwd_i, ex2_fwd_i}),
        .fallback_i   (a_q[lane]),
        .data_o       (ref_a),
        .hit_o        (),
        .stale_o      (ref_a_stale)
    );

    cor_fwd_pick #(
        .NUM_LANES(NUM_LANES),
        .NUM_SRC  (2)
    ) u_ref_b (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .reg_i        (ex1_rec_q[lane].dec.rs2),
        .shadow_side_i(ShadowSide),
        .views_i      ({ck_fwd_i, ex2_fwd_i}),
        .fallback_i   (b_q[lane]),
        .data_o       (ref_b),
        .hit_o        (),
        .stale_o      (ref_b_stale)
    );

    `COR_ASSERT(a_select_matches_pick,
                ex1_rec_q[lane].valid && ex1_rec_q[lane].role != ROLE_IDLE
                && !ex1_rec_q[lane].exc_valid && ex1_rec_q[lane].dec.rs1_re && !ref_a_stale
                && !flushed |-> ex1_a[lane] == ref_a)
    `COR_ASSERT(b_select_matches_pick,
                ex1_rec_q[lane].valid && ex1_rec_q[lane].role != ROLE_IDLE
                && !ex1_rec_q[lane].exc_valid && ex1_rec_q[lane].dec.rs2_re && !ref_b_stale
                && !flushed |-> ex1_b[lane] == ref_b)
`endif
  end

  for (genvar src = 0; src < NUM_LANES; src++) begin : g_ready
    assign ex2_ready[src] = ex2_fwd_i[src].ready;
  end

  // RR select register
  // A held RR group has EX2 held with it, so CK empties, its CK writer moves to WB and its WB
  // writer reaches the file.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_a_ck_q <= '0;
      rr_a_wb_q <= '0;
      rr_b_ck_q <= '0;
      rr_b_wb_q <= '0;
      rr_acc_ck_q <= '0;
      rr_acc_wb_q <= '0;
      rr_a_file_q <= '1;
      rr_b_file_q <= '1;
      rr_acc_file_q <= '1;
    end else if (!hold_rr_i) begin
      rr_a_ck_q <= rr_a_ck_d;
      rr_a_wb_q <= rr_a_wb_d;
      rr_b_ck_q <= rr_b_ck_d;
      rr_b_wb_q <= rr_b_wb_d;
      rr_acc_ck_q <= rr_acc_ck_d;
      rr_acc_wb_q <= rr_acc_wb_d;
      rr_a_file_q <= rr_a_file_d;
      rr_b_file_q <= rr_b_file_d;
      rr_acc_file_q <= rr_acc_file_d;
    end else begin
      rr_a_ck_q <= '0;
      rr_a_wb_q <= rr_a_ck_q;
      rr_b_ck_q <= '0;
      rr_b_wb_q <= rr_b_ck_q;
      rr_acc_ck_q <= '0;
      rr_acc_wb_q <= rr_acc_ck_q;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        rr_a_file_q[lane] <= !(|rr_a_ck_q[lane]);
        rr_b_file_q[lane] <= !(|rr_b_ck_q[lane]);
        rr_acc_file_q[lane] <= !(|rr_acc_ck_q[lane]);
      end
    end
  end

  // EX1 register
  // A kill clears the valid bits only, so the data registers load on the hold alone. A group
  // held in EX1 keeps its EX2 selects, because the EX2 group is held with it. The result it
  // took from CK is kept in the operand register, since CK empties behind the hold.
  logic [NUM_LANES-1:0] ex1_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex1_valid_q <= '0;
      ex1_new_q <= 1'b0;
    end else if (kill_ex1_i) begin
      ex1_valid_q <= '0;
      ex1_new_q <= 1'b0;
    end else if (!hold_ex1_i) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        ex1_valid_q[lane] <= rr_i[lane].valid && !kill_rr_i;
      end
      ex1_new_q <= rr_i[0].valid && !kill_rr_i;
    end else begin
      ex1_new_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex1_data_q <= '0;
      br_q <= '0;
      a_q <= '0;
      b_q <= '0;
      acc_q <= '0;
      ecc_err_q <= '0;
      gpr_fatal_q <= '0;
      acc_fatal_q <= '0;
      a_ex2_q <= '0;
      a_ck_q <= '0;
      b_ex2_q <= '0;
      b_ck_q <= '0;
      acc_ck_q <= '0;
      a_keep_q <= '1;
      b_keep_q <= '1;
      acc_keep_q <= '1;
    end else if (!hold_ex1_i) begin
      ex1_data_q <= rr_i;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        br_q[lane] <= branch_pre(rr_i[lane]);
        a_keep_q[lane] <= !(|a_ex2_d[lane]) && !(|a_ck_d[lane]);
        b_keep_q[lane] <= !(|b_ex2_d[lane]) && !(|b_ck_d[lane]);
        acc_keep_q[lane] <= !(|acc_ck_d[lane]);
      end
      a_q <= rr_a;
      b_q <= rr_b;
      acc_q <= rr_acc;
      ecc_err_q <= rr_ecc_err;
      gpr_fatal_q <= rr_gpr_fatal;
      acc_fatal_q <= rr_acc_fatal;
      a_ex2_q <= a_ex2_d;
      a_ck_q <= a_ck_d;
      b_ex2_q <= b_ex2_d;
      b_ck_q <= b_ck_d;
      acc_ck_q <= acc_ck_d;
    end else begin
      a_q <= ex1_a;
      b_q <= ex1_b;
      acc_q <= ex1_acc;
      a_ck_q <= '0;
      b_ck_q <= '0;
      acc_ck_q <= '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        a_keep_q[lane] <= !(|a_ex2_q[lane]);
        b_keep_q[lane] <= !(|b_ex2_q[lane]);
        acc_keep_q[lane] <= 1'b1;
      end
    end
  end

  always_comb begin
    ex1_rec_q = ex1_data_q;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      ex1_rec_q[lane].valid = ex1_valid_q[lane];
    end
  end

  assign ex1_rec_o = ex1_rec_q;
  assign ex1_br_o = br_q;
  assign ex1_a_o = ex1_a;
  assign ex1_b_o = ex1_b;
  assign ex1_acc_o = ex1_acc;
  assign ex1_ecc_err_o = ecc_err_q;
  assign ex1_gpr_fatal_o = gpr_fatal_q;
  assign ex1_acc_fatal_o = acc_fatal_q;
  assign ex1_new_o = ex1_new_q;

endmodule
