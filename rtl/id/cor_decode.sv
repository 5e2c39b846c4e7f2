// Decode stage

`include "cor_assert.svh"

module cor_decode
  import cor_pkg::*;
  import cor_fe_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8,
    parameter scheme_e     SCHEME    = SCHEME_PAIRED,
    parameter int unsigned NUM_REGS  = 64,
    parameter int unsigned NUM_LANES = (SCHEME == SCHEME_PAIRED) ? NUM_SLOTS : 2 * NUM_SLOTS,
    parameter int unsigned NUM_PAIRS = NUM_LANES / 2
) (
    input  logic                       clk_i,
    // The assertions' disable iff reads the asynchronous reset as a plain signal.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                       fe_valid_i,
    input  fe_bundle_t                 fe_bundle_i,
    output logic                       de_ready_o,
    output logic                       drained_o,
    input  logic                       kill_d_i,
    input  logic                       hold_rr_i,
    input  logic                       kill_rr_i,
    output lane_rec_t  [NUM_LANES-1:0] rr_o,
    output src_regs_t  [MAX_SLOTS-1:0] d_slot_src_o,
    output slot_t      [NUM_LANES-1:0] d_slot_o,
    input  logic                       pipe_empty_i,
    input  logic                       sb_stall_i,
    input  logic       [NUM_PAIRS-1:0] faulty_i,
    input  logic                       refresh_i,
    input  logic                       halt_i,
    input  logic                       gap_i,
    output logic                       itcm_fix_valid_o,
    output word_t                      itcm_fix_addr_o,
    output logic                       itcm_lost_o,
    output logic                       flag_err_o,
    output word_t                      flag_pc_o,
    output logic                       split_second_o
);

  localparam int unsigned REG_SPACE = 2 ** REG_W;

  `COR_STATIC_ASSERT(gen_lanes_check,
                     NUM_LANES == ((SCHEME == SCHEME_PAIRED) ? NUM_SLOTS : 2 * NUM_SLOTS),
                     "cor_decode: NUM_LANES does not match the scheme")

  // D register and skid entry. The predecoded NOP and class flags are not used: D compares
  // and decodes the codewords itself, so that one flip in a held flag cannot change a group.
  logic       d_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  fe_bundle_t d_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       skid_valid_q;
  fe_bundle_t skid_q;
  logic       ready_q;
  logic       transfer;
  logic       issue;
  logic       issue_ready;
  logic       bundle_done;
  logic       d_free;
  logic       take;
  logic       d_take;
  logic       more;

  assign transfer = fe_valid_i && ready_q && !kill_d_i;
  assign d_free   = !d_valid_q || bundle_done;

  // The bundle registers load without the kill, which clears only the valid bits
  assign take     = fe_valid_i && ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q    <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (kill_d_i) begin
      d_valid_q    <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (d_free) begin
      d_valid_q    <= skid_valid_q || transfer;
      skid_valid_q <= skid_valid_q && transfer;
    end else if (transfer) begin
      skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_q    <= '0;
      skid_q <= '0;
    end else if (d_take) begin
      if (skid_valid_q) begin
        d_q <= skid_q;
      end else if (take) begin
        d_q <= fe_bundle_i;
      end
      if (skid_valid_q && take) begin
        skid_q <= fe_bundle_i;
      end
    end else if (take) begin
      skid_q <= fe_bundle_i;
    end
  end

  // Check the fetch fault flag against its parity copy
  // A flag that fails its parity is not believed. The bundle then decodes as fetched and every
  // lane carries a correctable fetch error, so the gate withholds the group and it is refetched.
  logic flag_bad;
  logic fetch_fault;

  assign flag_bad    = ^{d_q.is_nop, d_q.uclass, d_q.fetch_fault, d_q.flag_parity};
  assign fetch_fault = d_q.fetch_fault && !flag_bad;

  // Take the bundle's mode, mandatory when its parity fails
  mode_e bundle_mode;

  assign bundle_mode = (^{d_q.mode, d_q.mode_parity}) ? MODE_MANDATORY : d_q.mode;

  // Steering, one copy per side
  role_e [NUM_PAIRS-1:0] role_main;
  role_e [NUM_PAIRS-1:0] role_shadow;
  slot_t [NUM_PAIRS-1:0] slot_main;
  slot_t [NUM_PAIRS-1:0] slot_shadow;
  logic [NUM_PAIRS-1:0] checked_main;
  logic [NUM_PAIRS-1:0] checked_shadow;
  grp_t grp_main;
  grp_t grp_shadow;
  logic [MAX_SLOTS-1:0] active;
  logic [MAX_SLOTS-1:0] group_slots;
  logic second;
  logic map_busy_main;
  logic map_busy_shadow;

  // The shadow copy's bundle-level outputs only feed its own lane records.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MAX_SLOTS-1:0] active_shadow;
  logic [MAX_SLOTS-1:0] group_slots_shadow;
  logic second_shadow;
  logic more_shadow;
  /* verilator lint_on UNUSEDSIGNAL */

  cor_steer #(
      .NUM_SLOTS(NUM_SLOTS),
      .SCHEME   (SCHEME),
      .SHADOW   (1'b0)
  ) u_steer_main (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (d_valid_q),
      .pc_i         (d_q.pc),
      .cw_i         (d_q.cw),
      .fault_i      (fetch_fault),
      .mode_i       (bundle_mode),
      .loop_i       (d_q.loop),
      .loop_back_i  (d_q.loop_back),
      .loop_target_i(d_q.loop_target),
      .issue_i      (issue),
      .kill_i       (kill_d_i),
      .faulty_i     (faulty_i),
      .refresh_i    (refresh_i),
      .role_o       (role_main),
      .slot_o       (slot_main),
      .checked_o    (checked_main),
      .grp_o        (grp_main),
      .active_o     (active),
      .group_slots_o(group_slots),
      .second_o     (second),
      .more_o       (more),
      .busy_o       (map_busy_main)
  );

  cor_steer #(
      .NUM_SLOTS(NUM_SLOTS),
      .SCHEME   (SCHEME),
      .SHADOW   (1'b1)
  ) u_steer_shadow (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (d_valid_q),
      .pc_i         (d_q.pc),
      .cw_i         (d_q.cw),
      .fault_i      (fetch_fault),
      .mode_i       (bundle_mode),
      .loop_i       (d_q.loop),
      .loop_back_i  (d_q.loop_back),
      .loop_target_i(d_q.loop_target),
      .issue_i      (issue),
      .kill_i       (kill_d_i),
      .faulty_i     (faulty_i),
      .refresh_i    (refresh_i),
      .role_o       (role_shadow),
      .slot_o       (slot_shadow),
      .checked_o    (checked_shadow),
      .grp_o        (grp_shadow),
      .active_o     (active_shadow),
      .group_slots_o(group_slots_shadow),
      .second_o     (second_shadow),
      .more_o       (more_shadow),
      .busy_o       (map_busy_shadow)
  );

  // Check and decode every slot for the bundle-level decisions
  dec_t [MAX_SLOTS-1:0] slot_dec;
  logic [MAX_SLOTS-1:0] slot_err;
  logic [MAX_SLOTS-1:0] slot_fatal;
  logic [MAX_SLOTS-1:0] slot_live;

  for (genvar s = 0; s < MAX_SLOTS; s++) begin : gen_slot
    if (s < NUM_SLOTS) begin : gen_used
      // The corrected word is not needed here: a corrected slot replays its group.
      /* verilator lint_off UNUSEDSIGNAL */
      word_t slot_data;
      /* verilator lint_on UNUSEDSIGNAL */

      cor_secded39_dec #(
          .ADDR_FOLD(1'b0)
      ) u_slot_check (
          .cw_i       (d_q.cw[s]),
          .word_addr_i('0),
          .data_o     (slot_data),
          .err_o      (slot_err[s]),
          .fatal_o    (slot_fatal[s])
      );

      cor_decoder #(
          .NUM_REGS(NUM_REGS)
      ) u_slot_decoder (
          .instr_i(d_q.cw[s][XLEN-1:0]),
          .dec_o  (slot_dec[s])
      );
    end else begin : gen_unused
      assign slot_err[s]   = 1'b0;
      assign slot_fatal[s] = 1'b0;
      assign slot_dec[s]   = '0;
    end
  end

  assign slot_live = active & ~slot_fatal & {MAX_SLOTS{!fetch_fault}};

  // Name each slot's source registers for the RR bypass selects
  for (genvar s = 0; s < MAX_SLOTS; s++) begin : gen_slot_src
    assign d_slot_src_o[s] = '{rs1: slot_dec[s].rs1, rs2: slot_dec[s].rs2, acc: slot_dec[s].acc};
  end

  // Apply the bundle rules
  logic [MAX_SLOTS-1:0] rule_first;
  // Only the lowest offending slot raises the exception, so the full vector stays unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MAX_SLOTS-1:0] rule_violation;
  /* verilator lint_on UNUSEDSIGNAL */

  cor_bundle_check #(
      .NUM_SLOTS(NUM_SLOTS),
      .SCHEME   (SCHEME)
  ) u_bundle_check (
      .dec_i            (slot_dec),
      .active_i         (slot_live),
      .violation_o      (rule_violation),
      .first_violation_o(rule_first)
  );

  // Collect bundle and group properties
  logic [MAX_SLOTS-1:0] slot_system;
  logic [MAX_SLOTS-1:0] slot_store;
  logic [MAX_SLOTS-1:0] slot_late;
  logic [MAX_SLOTS-1:0] slot_reads_late;
  logic [REG_SPACE-1:0] late_writes;
  logic [REG_SPACE-1:0] late_writes_q;
  logic                 late_valid_q;

  for (genvar s = 0; s < MAX_SLOTS; s++) begin : gen_props
    assign slot_system[s] = slot_live[s] && slot_dec[s].fu == FU_SYS;
    assign slot_store[s] = slot_live[s] && slot_dec[s].op inside {OP_SB, OP_SH, OP_SW};
    assign slot_late[s] = slot_live[s] && slot_dec[s].rd_we
                          && slot_dec[s].op inside {OP_LB, OP_LH, OP_LW, OP_LBU, OP_LHU,
                                                    OP_MUL, OP_MULH, OP_MULHSU, OP_MULHU,
                                                    OP_MULQ15, OP_MULQ31,
                                                    OP_ACCRD, OP_ACCRDL, OP_ACCRDH,
                                                    OP_DIV, OP_DIVU, OP_REM, OP_REMU};
    assign slot_reads_late[s] = slot_live[s]
                                && ((slot_dec[s].rs1_re && late_writes_q[slot_dec[s].rs1])
                                    || (slot_dec[s].rs2_re && late_writes_q[slot_dec[s].rs2]));
  end

  always_comb begin
    late_writes = '0;
    for (int unsigned s = 0; s < MAX_SLOTS; s++) begin
      if (slot_late[s]) begin
        late_writes[slot_dec[s].rd] = 1'b1;
      end
    end
  end

  // Mark the last writer of each register in the bundle
  // A later bypass then finds at most one writer per stage without comparing slots. The marks
  // leave out the steering: every slot after an issued one is issued unless it is a NOP, and a
  // NOP writes neither a register other than x0 nor an accumulator.
  logic [MAX_SLOTS-1:0] rd_last;
  logic [MAX_SLOTS-1:0] acc_last;

  always_comb begin
    for (int unsigned s = 0; s < MAX_SLOTS; s++) begin
      rd_last[s]  = 1'b1;
      acc_last[s] = 1'b1;
      for (int unsigned later = s + 1; later < MAX_SLOTS; later++) begin
        if (slot_dec[later].rd_we && slot_dec[later].rd == slot_dec[s].rd
            && slot_dec[s].rd != '0) begin
          rd_last[s] = 1'b0;
        end
        if (slot_dec[later].acc_we && slot_dec[later].acc == slot_dec[s].acc) begin
          acc_last[s] = 1'b0;
        end
      end
    end
  end

  logic bundle_system;
  logic bundle_ecc;
  logic group_store;

  assign bundle_system = |slot_system;
  assign bundle_ecc    = (|(active & slot_err) && !fetch_fault) || flag_bad;
  assign group_store   = |(slot_store & group_slots);

  // Decide whether the group leaves D
  logic stall_serial;
  logic serial_out_q;
  logic stall_store;
  logic stall_late;

  assign stall_serial = (bundle_system && !second && !pipe_empty_i) || serial_out_q;
  assign stall_store = group_store && sb_stall_i;
  assign stall_late = late_valid_q && |slot_reads_late;

  // Hold issue while either copy reloads its slot maps, for good once halted, and while the
  // checker self-test waits for an empty CK and WB
  assign issue_ready = d_valid_q && !hold_rr_i && !stall_serial && !stall_store && !stall_late
                       && !map_busy_main && !map_busy_shadow && !halt_i && !gap_i;
  assign issue = issue_ready && !kill_d_i;
  assign bundle_done = issue && !more;
  assign d_take = !d_valid_q || (issue_ready && !more);

  // Issue nothing behind a serializing bundle until the flush that follows its commit
  // The bundles behind it are fetched again anyway. A read that one of them took into EX1 would
  // mark an upset register for a silent rewrite, and whether it got that far depends on the
  // split cycles ahead of it, so the checking modes would differ by a replay.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      serial_out_q <= 1'b0;
    end else if (kill_d_i) begin
      serial_out_q <= 1'b0;
    end else if (bundle_done && bundle_system) begin
      serial_out_q <= 1'b1;
    end else if (pipe_empty_i) begin
      serial_out_q <= 1'b0;
    end
  end

  // Report a bundle whose flags fail their parity as its first group issues
  assign flag_err_o = issue && flag_bad && !second;
  assign flag_pc_o  = grp_main.bundle_pc;

  // Remember the late results of the bundle now entering RR. It follows the RR register,
  // so a held RR keeps the stall alive until the producer moves on to EX1.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_valid_q  <= 1'b0;
      late_writes_q <= '0;
    end else if (kill_rr_i) begin
      late_valid_q <= 1'b0;
    end else if (!hold_rr_i) begin
      late_valid_q  <= bundle_done;
      late_writes_q <= late_writes;
    end
  end

  // Register ready, low while a second group is still to issue
  logic skid_next;
  logic second_next;

  assign skid_next   = kill_d_i ? 1'b0 : d_free ? (skid_valid_q && transfer)
                                                : (skid_valid_q || transfer);
  assign second_next = !kill_d_i && (issue ? more : second && d_valid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= !skid_next && !second_next;
    end
  end

  assign de_ready_o = ready_q;

  // Tell fetch when D holds no bundle
  assign drained_o = !skid_valid_q && !d_valid_q;

  // Request one ITCM correction per bundle
  logic  [MAX_SLOTS-1:0] fix_slots;
  logic  [MAX_SLOTS-1:0] fix_first;
  slot_t                 fix_slot;
  logic                  fix_sent_q;
  logic                  fix_valid_q;
  word_t                 fix_addr_q;

  assign fix_slots = slot_err & {MAX_SLOTS{d_valid_q && !fetch_fault}};
  assign fix_first = fix_slots & ~(fix_slots - 1'b1);

  always_comb begin
    fix_slot = '0;
    for (int unsigned s = 0; s < MAX_SLOTS; s++) begin
      if (fix_first[s]) begin
        fix_slot = slot_t'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fix_sent_q  <= 1'b0;
      fix_valid_q <= 1'b0;
      fix_addr_q  <= '0;
    end else begin
      fix_valid_q <= |fix_slots && !fix_sent_q && !kill_d_i;
      if (|fix_slots && !fix_sent_q && !kill_d_i) begin
        fix_addr_q <= grp_main.bundle_pc + word_t'({fix_slot, 2'b00});
      end
      if (kill_d_i || d_free) begin
        fix_sent_q <= 1'b0;
      end else if (|fix_slots) begin
        fix_sent_q <= 1'b1;
      end
    end
  end

  assign itcm_fix_valid_o = fix_valid_q;
  assign itcm_fix_addr_o  = fix_addr_q;

  // Report one uncorrectable ITCM word per bundle
  logic [MAX_SLOTS-1:0] lost_slots;
  logic                 lost_sent_q;

  assign lost_slots = slot_fatal & {MAX_SLOTS{d_valid_q && !fetch_fault}};
  assign itcm_lost_o = |lost_slots && !lost_sent_q && !kill_d_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_sent_q <= 1'b0;
    end else if (kill_d_i || d_free) begin
      lost_sent_q <= 1'b0;
    end else if (|lost_slots) begin
      lost_sent_q <= 1'b1;
    end
  end

  // Build the lane records
  lane_rec_t [NUM_LANES-1:0] rec;

  for (genvar l = 0; l < NUM_LANES; l++) begin : gen_lane
    localparam int unsigned PAIR = l % NUM_PAIRS;
    localparam bit IS_SHADOW = l >= NUM_PAIRS;

    role_e role;
    slot_t slot;
    grp_t  grp;
    logic  checked;
    word_t lane_word;
    logic  lane_err;
    logic  lane_fatal;
    dec_t  lane_dec;
    logic  idle;
    word_t slot_pc;

    assign role    = IS_SHADOW ? role_shadow[PAIR] : role_main[PAIR];
    assign slot    = IS_SHADOW ? slot_shadow[PAIR] : slot_main[PAIR];
    assign checked = IS_SHADOW ? checked_shadow[PAIR] : checked_main[PAIR];
    assign grp     = IS_SHADOW ? grp_shadow : grp_main;
    assign idle    = role == ROLE_IDLE;
    assign slot_pc = grp.bundle_pc | word_t'({slot, 2'b00});

    // Take the slot's decode and check, which do not wait for the steering
    // The decode is of the word as fetched. A word with a correctable error withholds its
    // group, so its corrected form is never needed.
    assign lane_word  = d_q.cw[slot][XLEN-1:0];
    assign lane_dec   = slot_dec[slot];
    assign lane_err   = slot_err[slot];
    assign lane_fatal = slot_fatal[slot];

    assign d_slot_o[l] = slot;

    always_comb begin
      rec[l]           = '0;
      rec[l].valid     = issue;
      rec[l].role      = role;
      rec[l].slot      = slot;
      rec[l].checked   = checked;
      rec[l].grp       = grp;
      rec[l].pred      = d_q.pred;
      rec[l].serialize = bundle_system && !more;
      rec[l].exc_cause = EXC_INSTR_MISALIGNED;

      if (!idle) begin
        rec[l].dec        = lane_dec;
        rec[l].rd_last    = rd_last[slot];
        rec[l].acc_last   = acc_last[slot];
        rec[l].ifetch_ecc = !fetch_fault && (lane_err || bundle_ecc);
        rec[l].exc_tval   = lane_word;

        // Rank exceptions of this slot
        if (fetch_fault || lane_fatal) begin
          rec[l].exc_valid = 1'b1;
          rec[l].exc_cause = EXC_INSTR_ACCESS;
          rec[l].exc_tval  = slot_pc;
        end else if (lane_dec.illegal || rule_first[slot]) begin
          rec[l].exc_valid = 1'b1;
          rec[l].exc_cause = EXC_ILLEGAL;
        end else if (lane_dec.op == OP_ECALL) begin
          rec[l].exc_valid = 1'b1;
          rec[l].exc_cause = EXC_ECALL_M;
          rec[l].exc_tval  = '0;
        end else if (lane_dec.op == OP_EBREAK) begin
          rec[l].exc_valid = 1'b1;
          rec[l].exc_cause = EXC_BREAKPOINT;
          rec[l].exc_tval  = '0;
        end
      end
    end
  end

  // RR register
  // A kill clears the valid bits only, so the records load on the hold alone.
  lane_rec_t [NUM_LANES-1:0] rr_q;
  // The valid bits of the data copy are replaced by their own register
  /* verilator lint_off UNUSEDSIGNAL */
  lane_rec_t [NUM_LANES-1:0] rr_data_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [NUM_LANES-1:0] rr_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_valid_q <= '0;
    end else if (kill_rr_i) begin
      rr_valid_q <= '0;
    end else if (!hold_rr_i) begin
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        rr_valid_q[l] <= rec[l].valid;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_data_q <= '0;
    end else if (!hold_rr_i) begin
      rr_data_q <= rec;
    end
  end

  always_comb begin
    rr_q = rr_data_q;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      rr_q[l].valid = rr_valid_q[l];
    end
  end

  assign rr_o           = rr_q;
  assign split_second_o = issue && second;

  // Track the slots issued for the bundle in D
  logic [MAX_SLOTS-1:0] issued_q;
  logic [MAX_SLOTS-1:0] group_mains;
  logic [MAX_SLOTS-1:0] group_shadows;
  logic                 main_twice;

  always_comb begin
    group_mains   = '0;
    group_shadows = '0;
    main_twice    = 1'b0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (rec[l].role == ROLE_MAIN) begin
        main_twice               = main_twice || group_mains[rec[l].slot];
        group_mains[rec[l].slot] = 1'b1;
      end
      if (rec[l].role == ROLE_SHADOW) begin
        group_shadows[rec[l].slot] = 1'b1;
      end
    end
  end

  logic first_issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q       <= '0;
      first_issued_q <= 1'b0;
    end else if (kill_d_i || bundle_done) begin
      issued_q       <= '0;
      first_issued_q <= 1'b0;
    end else if (issue) begin
      issued_q       <= issued_q | group_mains;
      first_issued_q <= 1'b1;
    end
  end

  logic rr_copies_agree;

  always_comb begin
    rr_copies_agree = 1'b1;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (rr_q[l].valid != rr_q[0].valid || (rr_q[l].valid && rr_q[l].grp != rr_q[0].grp)) begin
        rr_copies_agree = 1'b0;
      end
    end
  end

  // Issue invariants
  `COR_ASSERT(ready_has_room, ready_q |-> !skid_valid_q)
  `COR_ASSERT(no_lost_bundle, transfer |-> d_free || !skid_valid_q)
  `COR_ASSERT(slot_once_per_group, issue |-> !main_twice)
  `COR_ASSERT(slot_once_per_bundle, issue |-> (group_mains & issued_q) == '0)
  `COR_ASSERT(
      slots_in_order,
      issue && issued_q != '0 && group_mains != '0 |-> (group_mains & ~(group_mains - 1'b1)) > issued_q)
  `COR_ASSERT(shadow_has_main, issue |-> (group_shadows & ~group_mains) == '0)
  `COR_ASSERT(all_live_slots_issue, bundle_done |-> (issued_q | group_mains) == active)
  `COR_ASSERT(group_copies_agree, rr_copies_agree)
  `COR_ASSERT(second_after_first, issue && second |-> first_issued_q)
  `COR_ASSERT(front_frozen_in_second, second && d_valid_q |-> !ready_q)
  `COR_ASSERT_KNOWN(rr_valid_known, rr_q[0].valid)

endmodule
