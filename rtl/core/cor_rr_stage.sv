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

    // RR group from decode
    input lane_rec_t [NUM_LANES-1:0] rr_i,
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

    // Bypass views
    input fwd_t     [NUM_LANES-1:0] ex2_fwd_i,
    input fwd_t     [NUM_LANES-1:0] ck_fwd_i,
    input fwd_t     [NUM_LANES-1:0] wb_fwd_i,
    input acc_fwd_t [NUM_LANES-1:0] ck_acc_fwd_i,
    input acc_fwd_t [NUM_LANES-1:0] wb_acc_fwd_i,

    // EX1 register control
    input logic hold_ex1_i,
    input logic kill_ex1_i,

    // EX1 group toward the lanes
    output lane_rec_t [NUM_LANES-1:0] ex1_rec_o,
    output word_t     [NUM_LANES-1:0] ex1_a_o,
    output word_t     [NUM_LANES-1:0] ex1_b_o,
    output dword_t    [NUM_LANES-1:0] ex1_acc_o,
    output logic      [NUM_LANES-1:0] ex1_ecc_err_o,
    output logic      [NUM_LANES-1:0] ex1_ecc_fatal_o,
    output logic                      ex1_new_o
);

  lane_rec_t [NUM_LANES-1:0] ex1_rec_q;
  word_t [NUM_LANES-1:0] a_q;
  word_t [NUM_LANES-1:0] b_q;
  /* verilator lint_off UNUSEDSIGNAL */
  dword_t [NUM_LANES-1:0] acc_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_LANES-1:0] ecc_err_q;
  logic [NUM_LANES-1:0] ecc_fatal_q;
  logic ex1_new_q;

  word_t [NUM_LANES-1:0] rr_a;
  word_t [NUM_LANES-1:0] rr_b;
  dword_t [NUM_LANES-1:0] rr_acc;
  logic [NUM_LANES-1:0] rr_a_hit;
  logic [NUM_LANES-1:0] rr_b_hit;
  logic [NUM_LANES-1:0] rr_acc_hit;
  logic [NUM_LANES-1:0] rr_ecc_err;
  logic [NUM_LANES-1:0] rr_ecc_fatal;
  logic rr_taken;

  word_t [NUM_LANES-1:0] ex1_a;
  word_t [NUM_LANES-1:0] ex1_b;
  dword_t [NUM_LANES-1:0] ex1_acc;
  logic [NUM_LANES-1:0] ex1_a_stale;
  logic [NUM_LANES-1:0] ex1_b_stale;

  fwd_t [1:0][NUM_LANES-1:0] rr_views;
  fwd_t [1:0][NUM_LANES-1:0] ex1_views;
  acc_fwd_t [1:0][NUM_LANES-1:0] acc_views;

  // Move the RR group into EX1 this cycle
  assign rr_taken  = !kill_rr_i && !kill_ex1_i && !hold_ex1_i;

  // Order the sources youngest first
  assign rr_views  = {wb_fwd_i, ck_fwd_i};
  assign ex1_views = {ck_fwd_i, ex2_fwd_i};
  assign acc_views = {wb_acc_fwd_i, ck_acc_fwd_i};

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    localparam logic ShadowSide = lane >= NUM_PAIRS;

    // Read the register file
    assign gpr_raddr_o[2*lane] = rr_i[lane].dec.rs1;
    assign gpr_raddr_o[2*lane+1] = rr_i[lane].dec.rs2;
    assign acc_raddr_o[lane] = rr_i[lane].dec.acc;

    // Bypass from CK and WB in RR
    cor_fwd_pick #(
        .NUM_LANES(NUM_LANES),
        .NUM_SRC  (2)
    ) u_rr_a (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .reg_i        (rr_i[lane].dec.rs1),
        .shadow_side_i(ShadowSide),
        .views_i      (rr_views),
        .fallback_i   (gpr_rdata_i[2*lane]),
        .data_o       (rr_a[lane]),
        .hit_o        (rr_a_hit[lane]),
        .stale_o      ()
    );

    cor_fwd_pick #(
        .NUM_LANES(NUM_LANES),
        .NUM_SRC  (2)
    ) u_rr_b (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .reg_i        (rr_i[lane].dec.rs2),
        .shadow_side_i(ShadowSide),
        .views_i      (rr_views),
        .fallback_i   (gpr_rdata_i[2*lane+1]),
        .data_o       (rr_b[lane]),
        .hit_o        (rr_b_hit[lane]),
        .stale_o      ()
    );

    // Report the file reads that enter EX1 with their flags
    assign gpr_rtaken_o[2*lane] = rr_taken && rr_i[lane].valid && rr_i[lane].dec.rs1_re
        && !rr_a_hit[lane];
    assign gpr_rtaken_o[2*lane+1] = rr_taken && rr_i[lane].valid && rr_i[lane].dec.rs2_re
        && !rr_b_hit[lane];
    assign acc_rtaken_o[lane] = MAC_LANES[lane] && rr_taken && rr_i[lane].valid
        && rr_i[lane].dec.acc_re && !rr_acc_hit[lane];

    // Flag read errors of operands that came from the file
    assign rr_ecc_err[lane] =
        (rr_i[lane].dec.rs1_re && !rr_a_hit[lane] && gpr_rerr_i[2*lane])
        || (rr_i[lane].dec.rs2_re && !rr_b_hit[lane] && gpr_rerr_i[2*lane+1])
        || (MAC_LANES[lane] && rr_i[lane].dec.acc_re && !rr_acc_hit[lane] && acc_rerr_i[lane]);
    assign rr_ecc_fatal[lane] =
        (rr_i[lane].dec.rs1_re && !rr_a_hit[lane] && gpr_rfatal_i[2*lane])
        || (rr_i[lane].dec.rs2_re && !rr_b_hit[lane] && gpr_rfatal_i[2*lane+1])
        || (MAC_LANES[lane] && rr_i[lane].dec.acc_re && !rr_acc_hit[lane] && acc_rfatal_i[lane]);

    // Bypass the accumulator in RR
    if (MAC_LANES[lane]) begin : g_acc
      cor_acc_pick #(
          .NUM_LANES(NUM_LANES),
          .NUM_SRC  (2)
      ) u_rr_acc (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .acc_i        (rr_i[lane].dec.acc),
          .shadow_side_i(ShadowSide),
          .views_i      (acc_views),
          .fallback_i   (acc_rdata_i[lane]),
          .data_o       (rr_acc[lane]),
          .hit_o        (rr_acc_hit[lane])
      );

      // Refresh the carried accumulator while EX1 holds
      cor_acc_pick #(
          .NUM_LANES(NUM_LANES),
          .NUM_SRC  (2)
      ) u_ex1_acc (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .acc_i        (ex1_rec_q[lane].dec.acc),
          .shadow_side_i(ShadowSide),
          .views_i      (acc_views),
          .fallback_i   (acc_q[lane]),
          .data_o       (ex1_acc[lane]),
          .hit_o        ()
      );
    end else begin : g_no_acc
      assign rr_acc[lane] = '0;
      assign rr_acc_hit[lane] = 1'b0;
      assign ex1_acc[lane] = '0;
    end

    // Bypass from EX2 and CK in EX1
    cor_fwd_pick #(
        .NUM_LANES(NUM_LANES),
        .NUM_SRC  (2)
    ) u_ex1_a (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .reg_i        (ex1_rec_q[lane].dec.rs1),
        .shadow_side_i(ShadowSide),
        .views_i      (ex1_views),
        .fallback_i   (a_q[lane]),
        .data_o       (ex1_a[lane]),
        .hit_o        (),
        .stale_o      (ex1_a_stale[lane])
    );

    cor_fwd_pick #(
        .NUM_LANES(NUM_LANES),
        .NUM_SRC  (2)
    ) u_ex1_b (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .reg_i        (ex1_rec_q[lane].dec.rs2),
        .shadow_side_i(ShadowSide),
        .views_i      (ex1_views),
        .fallback_i   (b_q[lane]),
        .data_o       (ex1_b[lane]),
        .hit_o        (),
        .stale_o      (ex1_b_stale[lane])
    );

    `COR_ASSERT(no_stale_operand_a,
                !(ex1_rec_q[lane].valid && ex1_rec_q[lane].role != ROLE_IDLE
                  && ex1_rec_q[lane].dec.rs1_re && ex1_a_stale[lane]))
    `COR_ASSERT(no_stale_operand_b,
                !(ex1_rec_q[lane].valid && ex1_rec_q[lane].role != ROLE_IDLE
                  && ex1_rec_q[lane].dec.rs2_re && ex1_b_stale[lane]))
  end

  // EX1 register
  // A group held in EX1 keeps refreshing its operands, because the producers it bypassed
  // from move on to WB and commit while it waits.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex1_rec_q <= '0;
      a_q <= '0;
      b_q <= '0;
      acc_q <= '0;
      ecc_err_q <= '0;
      ecc_fatal_q <= '0;
      ex1_new_q <= 1'b0;
    end else if (kill_ex1_i) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        ex1_rec_q[lane].valid <= 1'b0;
      end
      ex1_new_q <= 1'b0;
    end else if (!hold_ex1_i) begin
      ex1_rec_q <= rr_i;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        ex1_rec_q[lane].valid <= rr_i[lane].valid && !kill_rr_i;
      end
      a_q <= rr_a;
      b_q <= rr_b;
      acc_q <= rr_acc;
      ecc_err_q <= rr_ecc_err;
      ecc_fatal_q <= rr_ecc_fatal;
      ex1_new_q <= rr_i[0].valid && !kill_rr_i;
    end else begin
      a_q <= ex1_a;
      b_q <= ex1_b;
      acc_q <= ex1_acc;
      ex1_new_q <= 1'b0;
    end
  end

  assign ex1_rec_o = ex1_rec_q;
  assign ex1_a_o = ex1_a;
  assign ex1_b_o = ex1_b;
  assign ex1_acc_o = ex1_acc;
  assign ex1_ecc_err_o = ecc_err_q;
  assign ex1_ecc_fatal_o = ecc_fatal_q;
  assign ex1_new_o = ex1_new_q;

endmodule
