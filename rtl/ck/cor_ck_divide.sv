// Divide commit flag of the CK group

`include "cor_assert.svh"

module cor_ck_divide
  import cor_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8,
    parameter scheme_e SCHEME = SCHEME_PAIRED,
    parameter int unsigned NUM_LANES = (SCHEME == SCHEME_PAIRED) ? NUM_SLOTS : 2 * NUM_SLOTS,
    parameter int unsigned NUM_PAIRS = NUM_LANES / 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Core's own CK records
    input ck_rec_t [NUM_LANES-1:0] ck_i,
    input logic                    hold_ck_i,
    input logic                    kill_ck_i,

    // WB group holds a divide that commits with it, in user (bit 0) and machine mode (bit 1)
    output logic [1:0] wb_div_commit_o
);

  // Derived sizes must match the build
  localparam int unsigned BUILD_LANES = (SCHEME == SCHEME_PAIRED) ? NUM_SLOTS : 2 * NUM_SLOTS;

  `COR_STATIC_ASSERT(g_check_lanes, NUM_LANES == BUILD_LANES && NUM_PAIRS == NUM_LANES / 2,
                     "lane and pair counts do not match NUM_SLOTS and SCHEME")

  logic advance;
  logic [1:0] div_commit_d, div_commit_q;
  logic [MAX_SLOTS-1:0] stop_machine, stop_user, clear_machine, clear_user;
  logic [NUM_LANES-1:0] lane_main;

  // Move on with the CK group
  assign advance = !hold_ck_i && !kill_ck_i;

  // Mark the slots that stop the group
  // The gate stops a group at the lowest slot with an exception or an uncorrectable operand, and
  // at an MRET in user mode. Both outcomes are kept, and WB picks one by the privilege level.
  always_comb begin
    stop_machine = '0;
    stop_user = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_main[l] = ck_i[l].valid && ck_i[l].role == ROLE_MAIN
          && (SCHEME == SCHEME_PAIRED || l < NUM_PAIRS);
      if ((lane_main[l] && ck_i[l].exc_valid)
          || (ck_i[l].valid && ck_i[l].role != ROLE_IDLE && ck_i[l].ecc_fatal)) begin
        stop_machine[ck_i[l].slot] = 1'b1;
      end
      if (lane_main[l] && ck_i[l].op == OP_MRET) begin
        stop_user[ck_i[l].slot] = 1'b1;
      end
    end
    stop_user = stop_user | stop_machine;
  end

  for (genvar s = 0; s < MAX_SLOTS; s++) begin : g_slot
    assign clear_machine[s] = !(|stop_machine[s:0]);
    assign clear_user[s] = !(|stop_user[s:0]);
  end

  // Find a divide ahead of every stop
  always_comb begin
    div_commit_d = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (lane_main[l] && ck_i[l].op inside {[OP_DIV : OP_REMU]}) begin
        div_commit_d[0] = div_commit_d[0] || clear_user[ck_i[l].slot];
        div_commit_d[1] = div_commit_d[1] || clear_machine[ck_i[l].slot];
      end
    end
    div_commit_d = advance ? div_commit_d : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_commit_q <= '0;
    end else begin
      div_commit_q <= div_commit_d;
    end
  end

  assign wb_div_commit_o = div_commit_q;

endmodule
