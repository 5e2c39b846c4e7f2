// Steering-copy forces for the required-pair check

// A program asks for a force with a marker word in slot 0 of a bundle: addi x0, x0, 0x7e0 + k.
// Kind 1 gives the shadow copy's group record another mode, kind 2 gives it other required
// pairs, kind 3 drops pair 0 from both copies' lane roles while its required bit stays, and
// kind 4 moves both copies' group records to the next bundle, bundle PC and next PC alike, so
// that only the resume PC differs. Kind 4 needs a marked bundle of one group without a branch.
// Each kind is forced once, for the cycle in which the marked group issues, and the group must
// then be withheld within a few cycles, kind 4 for its resume PC.
module tb_steer_force
  import cor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni
);

  localparam word_t MARKER_BASE = 32'h7e00_0013;
  localparam int unsigned NUM_KINDS = 4;
  localparam word_t BUNDLE_BYTES = word_t'(4 * cor_cfg_pkg::NUM_SLOTS);
  localparam int unsigned WITHHOLD_WINDOW = 8;

  bit          [NUM_KINDS:1] done;
  int unsigned               active_kind;
  int unsigned               waited;
  word_t                     slot0_word;
  int unsigned               marker_kind;

  assign slot0_word = u_front.u_decode.d_q.cw[0][XLEN-1:0];

  always_comb begin
    marker_kind = 0;
    for (int unsigned kind = 1; kind <= NUM_KINDS; kind++) begin
      if (slot0_word == (MARKER_BASE | (word_t'(kind) << 20))) begin
        marker_kind = kind;
      end
    end
  end

  // Force for one cycle when the marked group issues
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      done = '0;
      active_kind = 0;
    end else if (active_kind != 0 && waited == 0) begin
      release u_front.u_decode.u_steer_shadow.grp_o.mode;
      release u_front.u_decode.u_steer_shadow.grp_o.req_pairs;
      release u_front.u_decode.u_steer_main.checked_o[0];
      release u_front.u_decode.u_steer_shadow.checked_o[0];
      release u_front.u_decode.u_steer_shadow.role_o[0];
      release u_front.u_decode.u_steer_main.grp_o.bundle_pc;
      release u_front.u_decode.u_steer_shadow.grp_o.bundle_pc;
      release u_front.u_decode.u_steer_main.grp_o.next_pc;
      release u_front.u_decode.u_steer_shadow.grp_o.next_pc;
      waited = 1;
    end else if (active_kind == 0 && marker_kind != 0 && !done[marker_kind] && u_front.u_decode.issue) begin
      // The decode stage asserts that its two copies agree, which the force breaks on purpose.
      $assertoff;
      active_kind = marker_kind;
      waited = 0;
      done[marker_kind] = 1'b1;
      $display("steer force %0d: forced on the group of bundle %08h", marker_kind,
               u_front.u_decode.d_q.pc);
      unique case (marker_kind)
        1: force u_front.u_decode.u_steer_shadow.grp_o.mode = MODE_MANDATORY;
        2: force u_front.u_decode.u_steer_shadow.grp_o.req_pairs = 4'b0001;
        4: begin
          force u_front.u_decode.u_steer_main.grp_o.bundle_pc = u_front.u_decode.d_q.pc + BUNDLE_BYTES;
          force u_front.u_decode.u_steer_shadow.grp_o.bundle_pc = u_front.u_decode.d_q.pc + BUNDLE_BYTES;
          force u_front.u_decode.u_steer_main.grp_o.next_pc = u_front.u_decode.d_q.pc + 2 * BUNDLE_BYTES;
          force u_front.u_decode.u_steer_shadow.grp_o.next_pc = u_front.u_decode.d_q.pc + 2 * BUNDLE_BYTES;
        end
        default: begin
          force u_front.u_decode.u_steer_main.checked_o[0] = 1'b0;
          force u_front.u_decode.u_steer_shadow.checked_o[0] = 1'b0;
          force u_front.u_decode.u_steer_shadow.role_o[0] = ROLE_IDLE;
        end
      endcase
    end
  end

  // Expect the forced group to be withheld. The check runs on the falling edge, so that the
  // assertions are back on when the rising edge samples the withhold, and the cover points count
  // it.
  always @(negedge clk_i) begin
    if (rst_ni && active_kind != 0 && waited != 0) begin
      if (u_check_commit.u_gate.withhold_o) begin
        $display("steer force %0d: group withheld, cause %0d, copies differ %0b, unchecked %0b",
                 active_kind, u_check_commit.u_gate.withhold_cause_o,
                 u_check_commit.u_gate.steer_differs, u_check_commit.u_gate.pair_unchecked);
        if (active_kind == 4 && u_check_commit.u_gate.withhold_cause_o != WH_RESUME_PC) begin
          $error("steer force 4: withheld for cause %0d, not for its resume PC",
                 u_check_commit.u_gate.withhold_cause_o);
        end
        $asserton;
        active_kind = 0;
      end else if (waited >= WITHHOLD_WINDOW) begin
        $error("steer force %0d: the forced group was not withheld", active_kind);
        active_kind = 0;
      end else begin
        waited++;
      end
    end
  end

endmodule

bind cor_core tb_steer_force u_steer_force (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);
