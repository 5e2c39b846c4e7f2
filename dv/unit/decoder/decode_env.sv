// Decode stage environment for one build

module decode_env
  import cor_pkg::*;
  import cor_fe_pkg::*;
  import decoder_tb_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8,
    parameter scheme_e     SCHEME    = SCHEME_PAIRED,
    parameter int unsigned NUM_REGS  = 64,
    parameter string       NAME      = "paired 8"
) (
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned NUM_LANES = (SCHEME == SCHEME_PAIRED) ? NUM_SLOTS : 2 * NUM_SLOTS;
  localparam int unsigned NUM_PAIRS = NUM_LANES / 2;
  localparam int unsigned BUNDLE_BYTES = 4 * NUM_SLOTS;
  localparam int unsigned HALF = NUM_SLOTS / 2;

  // Clock, reset and stimulus
  logic                       clk;
  logic                       rst_n;
  logic                       fe_valid;
  fe_bundle_t                 fe_bundle;
  logic                       de_ready;
  mode_e                      mode;
  logic                       kill_d;
  logic                       hold_rr;
  logic                       kill_rr;
  lane_rec_t  [NUM_LANES-1:0] rr;
  logic                       pipe_empty;
  logic                       sb_stall;
  logic                       fix_valid;
  word_t                      fix_addr;
  logic                       split_second;
  logic       [NUM_PAIRS-1:0] faulty;
  logic                       halt;

  initial clk = 1'b0;
  always #5 clk = !clk;

  cor_decode #(
      .NUM_SLOTS(NUM_SLOTS),
      .SCHEME   (SCHEME),
      .NUM_REGS (NUM_REGS)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .fe_valid_i      (fe_valid),
      .fe_bundle_i     (fe_bundle),
      .de_ready_o      (de_ready),
      .kill_d_i        (kill_d),
      .hold_rr_i       (hold_rr),
      .kill_rr_i       (kill_rr),
      .rr_o            (rr),
      .pipe_empty_i    (pipe_empty),
      .sb_stall_i      (sb_stall),
      .faulty_i        (faulty),
      .refresh_i       (kill_d),
      .halt_i          (halt),
      .gap_i           (1'b0),
      .itcm_fix_valid_o(fix_valid),
      .itcm_fix_addr_o (fix_addr),
      .split_second_o  (split_second)
  );

  int errors;
  assign errors_o = errors;

  function automatic void fail(string message);
    errors++;
    $display("FAIL [%s] %s", NAME, message);
  endfunction

  // Check that the bundle rules never flag a slot beyond the build
  if (NUM_SLOTS < MAX_SLOTS) begin : gen_unused_rules
    always @(negedge clk) begin
      if (rst_n && (u_dut.rule_violation[MAX_SLOTS-1:NUM_SLOTS] != '0
                    || u_dut.rule_first[MAX_SLOTS-1:NUM_SLOTS] != '0)) begin
        fail($sformatf("bundle rules flag unused slots: violation %b first %b",
                       u_dut.rule_violation, u_dut.rule_first));
      end
    end
  end

  // Bundles and their expected groups
  typedef struct {
    fe_bundle_t fe;
    ins_t       ins[MAX_SLOTS];
    int         flips[MAX_SLOTS];
  } item_t;

  typedef struct {
    lane_rec_t lane[NUM_LANES];
    bit        check_dec[NUM_LANES];
    bit        check_exc;
    bit        check_marks;
    string     label;
  } group_t;

  group_t expected        [$];
  word_t  expected_fix    [$];
  word_t  seen_fix        [$];
  int     group_cycle     [$];
  int     second_cycle    [$];
  int     transfer_cycle  [$];
  int     cycle;
  int     seen_rule;
  int     seen_fatal;
  int     seen_ecc;
  int     seen_fault;
  int     seen_split;
  int     seen_not_last;
  int     seen_resume;
  int     seen_system;
  int     seen_long;
  int     model_violation;
  bit     random_waits;
  int     hold_percent;
  int     compared;

  // Classify a slot for the rules
  function automatic bit is_memory_slot(int s);
    return s == 0 || (s == 1 && !(SCHEME == SCHEME_PAIRED && NUM_SLOTS == 2));
  endfunction

  function automatic bit is_multiply_slot(int s);
    if (SCHEME == SCHEME_DEDICATED) begin
      return s < 2;
    end
    return s < 2 || s == NUM_PAIRS || s == NUM_PAIRS + 1;
  endfunction

  // Substitute pair and lane of a slot of a faulty pair: a healthy one with every unit the slot
  // may need, the highest for a lower-half slot and the lowest for an upper-half slot
  function automatic int ref_pair(int s);
    int home;
    int best;
    home = s % NUM_PAIRS;
    if (!faulty[home]) return home;
    best = -1;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      bit capable;
      capable = !(is_multiply_slot(s) || is_memory_slot(s)) || p < 2;
      if (capable && !faulty[p] && (best < 0 || s < HALF)) best = p;
    end
    return best < 0 ? home : best;
  endfunction

  function automatic int ref_lane(int s);
    int best;
    if (!faulty[s%NUM_PAIRS]) return s;
    best = -1;
    for (int l = 0; l < NUM_LANES; l++) begin
      bit capable;
      if (is_memory_slot(s)) begin
        capable = l < 2 && is_memory_slot(l);
      end else if (is_multiply_slot(s)) begin
        capable = l % NUM_PAIRS < 2;
      end else begin
        capable = 1;
      end
      if (capable && !faulty[l%NUM_PAIRS] && (best < 0 || s < HALF)) best = l;
    end
    return best < 0 ? s : best;
  endfunction

  // Reference model of one bundle, written from the bundle rules and checking modes
  function automatic void model(item_t item, mode_e mode_in);
    word_t bundle_pc;
    int    resume;
    bit    fault;
    bit    live[MAX_SLOTS];
    bit    fatal[MAX_SLOTS];
    bit    part[MAX_SLOTS];
    dec_t  d[MAX_SLOTS];
    bit    ecc;
    bit    system;
    int    first_violation;
    mode_e m;
    int    groups;
    int    group_first[MAX_SLOTS];
    int    group_last [MAX_SLOTS];
    bit    split;
    bit    upper_busy;
    int    fix_slot;

    bundle_pc = item.fe.pc & ~word_t'(BUNDLE_BYTES - 1);
    resume    = (item.fe.pc >> 2) % NUM_SLOTS;
    fault     = item.fe.fetch_fault;
    ecc       = 0;
    fix_slot  = -1;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      bit nop;
      nop      = !fault && item.fe.cw[s] == encode39(NOP_WORD);
      live[s]  = s >= resume && !nop;
      fatal[s] = !fault && item.flips[s] == 2;
      part[s]  = live[s] && !fatal[s] && !fault;
      d[s]     = expected_dec(item.ins[s], NUM_REGS);
      if (live[s] && !fault && item.flips[s] == 1) begin
        ecc = 1;
      end
      if (!fault && item.flips[s] == 1 && fix_slot < 0) begin
        fix_slot = s;
      end
    end
    if (fix_slot >= 0) begin
      expected_fix.push_back(bundle_pc + 4 * fix_slot);
    end

    // Find the lowest slot that breaks a rule
    first_violation = -1;
    system          = 0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      bit bad;
      if (!part[s]) begin
        continue;
      end
      bad = 0;
      for (int w = 0; w < NUM_SLOTS; w++) begin
        if (w == s || !part[w]) begin
          continue;
        end
        if (d[w].rd_we && d[s].rs1_re && d[s].rs1 == d[w].rd) bad = 1;
        if (d[w].rd_we && d[s].rs2_re && d[s].rs2 == d[w].rd) bad = 1;
        if (d[w].acc_we && d[s].acc_re && d[s].acc == d[w].acc) bad = 1;
      end
      if ((d[s].fu == FU_BRANCH || d[s].fu == FU_SYS) && s != NUM_SLOTS - 1) bad = 1;
      if (d[s].fu == FU_MEM && !is_memory_slot(s)) bad = 1;
      if ((d[s].fu == FU_MUL || d[s].fu == FU_DIV) && !is_multiply_slot(s)) bad = 1;
      if (bad && first_violation < 0) begin
        first_violation = s;
      end
      if (d[s].fu == FU_SYS) begin
        system = 1;
      end
    end

    // Pick the mode and cut the bundle into groups, one slot at a time
    m = (SCHEME == SCHEME_DEDICATED || mode_in == mode_e'(2'd3)) ? MODE_MANDATORY : mode_in;
    groups = 0;
    begin
      int start;
      start = resume;
      while (start < NUM_SLOTS) begin
        bit used[NUM_LANES];
        int last;
        foreach (used[k]) used[k] = 0;
        upper_busy = 0;
        for (int s = HALF; s < NUM_SLOTS; s++) begin
          upper_busy |= live[s] && s >= start;
        end
        last = NUM_SLOTS - 1;
        for (int s = start; s < NUM_SLOTS && SCHEME == SCHEME_PAIRED; s++) begin
          int key;
          if (m == MODE_MANDATORY && s == HALF && start < HALF && upper_busy) begin
            last = s - 1;
            break;
          end
          if (!live[s]) continue;
          key = (m == MODE_MANDATORY) ? ref_pair(s) : ref_lane(s);
          if (used[key]) begin
            last = s - 1;
            break;
          end
          used[key] = 1;
        end
        group_first[groups] = start;
        group_last[groups]  = last;
        groups++;
        start = last + 1;
      end
    end
    split = groups > 1;

    model_violation = first_violation;
    seen_rule += first_violation >= 0 && !ecc;
    seen_ecc += ecc;
    seen_fault += fault;
    seen_split += split;
    seen_long += groups > 2;
    seen_resume += resume != 0;
    seen_system += system;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      seen_fatal += live[s] && fatal[s];
    end

    for (int g = 0; g < groups; g++) begin
      group_t grp;
      grp_t   fields;
      role_e  role   [NUM_LANES];
      int     slot   [NUM_LANES];
      bit     checked[NUM_LANES];
      bit     in_group[MAX_SLOTS];

      fields            = '0;
      fields.bundle_pc  = bundle_pc;
      fields.first_slot = slot_t'(group_first[g]);
      fields.last_slot  = slot_t'(group_last[g]);
      fields.next_pc    = bundle_pc + word_t'(4 * (group_last[g] + 1));
      fields.mode       = m;
      fields.split      = split;
      fields.second     = g == 1;
      fields.bundle_end = g == groups - 1;
      for (int s = 0; s < MAX_SLOTS; s++) begin
        in_group[s] = s < NUM_SLOTS && live[s] && s >= group_first[g] && s <= group_last[g];
      end

      for (int l = 0; l < NUM_LANES; l++) begin
        role[l]    = ROLE_IDLE;
        slot[l]    = 0;
        checked[l] = 0;
      end

      if (SCHEME == SCHEME_DEDICATED) begin
        for (int s = 0; s < NUM_SLOTS; s++) begin
          if (live[s]) begin
            role[s]              = ROLE_MAIN;
            role[s+NUM_SLOTS]    = ROLE_SHADOW;
            slot[s]              = s;
            slot[s+NUM_SLOTS]    = s;
            checked[s]           = 1;
            checked[s+NUM_SLOTS] = 1;
          end
        end
      end else if (m == MODE_MANDATORY) begin
        for (int s = 0; s < NUM_SLOTS; s++) begin
          if (in_group[s]) begin
            int p;
            p                    = ref_pair(s);
            role[p]              = ROLE_MAIN;
            role[p+NUM_PAIRS]    = ROLE_SHADOW;
            slot[p]              = s;
            slot[p+NUM_PAIRS]    = s;
            checked[p]           = 1;
            checked[p+NUM_PAIRS] = 1;
          end
        end
      end else begin
        for (int s = 0; s < NUM_SLOTS; s++) begin
          if (in_group[s]) begin
            role[ref_lane(s)] = ROLE_MAIN;
            slot[ref_lane(s)] = s;
          end
        end
        if (m == MODE_OPPORTUNISTIC) begin
          for (int p = 0; p < NUM_PAIRS; p++) begin
            if (role[p] == ROLE_MAIN && role[p+NUM_PAIRS] == ROLE_IDLE) begin
              role[p+NUM_PAIRS]    = ROLE_SHADOW;
              slot[p+NUM_PAIRS]    = slot[p];
              checked[p]           = 1;
              checked[p+NUM_PAIRS] = 1;
            end
          end
        end
      end

      // Require every pair that the mode checks
      for (int p = 0; p < NUM_PAIRS; p++) begin
        fields.req_pairs[p] = checked[p];
      end

      // Fill each lane record
      grp.check_exc = !ecc;

      // Trust the last-writer marks only where every issued word decodes as written
      grp.check_marks = !fault;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (live[s] && item.flips[s] != 0) grp.check_marks = 0;
      end
      grp.label     = $sformatf("bundle %08h group %0d", item.fe.pc, g);
      for (int l = 0; l < NUM_LANES; l++) begin
        lane_rec_t rec;
        int        s;
        rec              = '0;
        rec.valid        = 1;
        rec.role         = role[l];
        rec.grp          = fields;
        rec.pred         = item.fe.pred;
        rec.serialize    = system && g == groups - 1;
        grp.check_dec[l] = 0;
        if (role[l] != ROLE_IDLE) begin
          s                = slot[l];
          rec.slot         = slot_t'(s);
          rec.checked      = checked[l];
          rec.dec          = d[s];
          rec.ifetch_ecc   = ecc;
          rec.rd_last      = 1;
          rec.acc_last     = 1;
          for (int later = s + 1; later < NUM_SLOTS; later++) begin
            if (live[later] && d[later].rd_we && d[later].rd == d[s].rd && d[s].rd != 0) begin
              rec.rd_last = 0;
            end
            if (live[later] && d[later].acc_we && d[later].acc == d[s].acc) rec.acc_last = 0;
          end
          seen_not_last += !rec.rd_last || !rec.acc_last;
          // A word with a flipped data bit decodes as fetched, and its group is withheld
          grp.check_dec[l] = !fault && !fatal[s] && item.fe.cw[s][XLEN-1:0] == item.ins[s].word;
          rec.exc_tval     = item.ins[s].word;
          if (fault || fatal[s]) begin
            rec.exc_valid = 1;
            rec.exc_cause = EXC_INSTR_ACCESS;
            rec.exc_tval  = bundle_pc + 4 * s;
          end else if (d[s].illegal || s == first_violation) begin
            rec.exc_valid = 1;
            rec.exc_cause = EXC_ILLEGAL;
          end else if (d[s].op == OP_ECALL) begin
            rec.exc_valid = 1;
            rec.exc_cause = EXC_ECALL_M;
            rec.exc_tval  = '0;
          end else if (d[s].op == OP_EBREAK) begin
            rec.exc_valid = 1;
            rec.exc_cause = EXC_BREAKPOINT;
            rec.exc_tval  = '0;
          end
        end
        grp.lane[l] = rec;
      end
      expected.push_back(grp);
    end
  endfunction

  // Run the model from this one block and hand bundles to it by event. Verilator inlines a
  // function at every call, and a call in each directed case made the testbench C++ 220 MB.
  item_t model_item;
  mode_e model_mode;
  event  model_start;
  event  model_done;

  always @(model_start) begin
    model(model_item, model_mode);
    ->model_done;
  end

  task automatic predict(item_t item, mode_e mode_in);
    model_item = item;
    model_mode = mode_in;
    ->model_start;
    @(model_done);
  endtask

  // Compare a group leaving RR
  function automatic void compare(lane_rec_t [NUM_LANES-1:0] got);
    group_t exp;
    if (expected.size() == 0) begin
      fail("group issued with none expected");
      return;
    end
    exp = expected.pop_front();
    compared++;
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_rec_t g;
      lane_rec_t e;
      g = got[l];
      e = exp.lane[l];
      if (!exp.check_dec[l]) begin
        g.dec = '0;
        e.dec = '0;
      end
      if (!exp.check_marks) begin
        g.rd_last  = 0;
        e.rd_last  = 0;
        g.acc_last = 0;
        e.acc_last = 0;
      end
      if (!exp.check_exc) begin
        g.serialize = 0;
        e.serialize = 0;
        g.exc_valid = 0;
        g.exc_cause = EXC_INSTR_MISALIGNED;
        g.exc_tval  = '0;
        e.exc_valid = 0;
        e.exc_cause = EXC_INSTR_MISALIGNED;
        e.exc_tval  = '0;
      end
      if (g !== e) begin
        fail($sformatf("%s lane %0d", exp.label, l));
        $display(
            "  got valid %0d role %s slot %0d checked %0d grp %h ecc %0d exc %0d/%0d/%08h ser %0d op %s",
            g.valid, g.role.name(), g.slot, g.checked, g.grp, g.ifetch_ecc, g.exc_valid,
            g.exc_cause, g.exc_tval, g.serialize, g.dec.op.name());
        $display(
            "  exp valid %0d role %s slot %0d checked %0d grp %h ecc %0d exc %0d/%0d/%08h ser %0d op %s",
            e.valid, e.role.name(), e.slot, e.checked, e.grp, e.ifetch_ecc, e.exc_valid,
            e.exc_cause, e.exc_tval, e.serialize, e.dec.op.name());
        $display("  got last writer %0d/%0d, expected %0d/%0d", g.rd_last, g.acc_last, e.rd_last,
                 e.acc_last);
      end
    end
  endfunction

  // Build bundles
  function automatic bit kind_fits(int kind, int s);
    if (kind inside {14, 15, 16, 19, 20, 21, 22, 23, 37}) return s == NUM_SLOTS - 1;
    if (kind inside {10, 11, 12, 13, 38}) return is_memory_slot(s);
    if (kind inside {3, 4, 5, 6, 26, 29, 30, 31, 32, 33}) return is_multiply_slot(s);
    return 1;
  endfunction

  function automatic ins_t near_nop();
    /*verilator no_inline_task*/
    dec_t d;
    d       = with_op(FU_ALU, OP_ADD);
    d       = with_rs1(d, 1);
    d.b_imm = 1'b1;
    return mk("addi x0, x1, 0", enc_i(0, 1, 0, 0, OPC_OP_IMM), d);
  endfunction

  function automatic item_t random_item(int nop_percent, bit allow_faults);
    /*verilator no_inline_task*/
    item_t item;
    bit    careful;
    word_t base;
    careful = $urandom_range(0, 99) < 75;
    base = word_t'($urandom_range(0, 4095)) * BUNDLE_BYTES;
    item.fe = '0;
    item.fe.pc = base + 4 * (($urandom_range(0, 3) == 0) ? $urandom_range(0, NUM_SLOTS - 1) : 0);
    item.fe.pred.taken = 1'($urandom_range(0, 1));
    item.fe.pred.target = $urandom & ~32'h3;
    for (int s = 0; s < MAX_SLOTS; s++) begin
      item.ins[s]   = ins_nop();
      item.flips[s] = 0;
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if ($urandom_range(0, 99) >= nop_percent) begin
        int kind;
        if ($urandom_range(0, 19) == 0) begin
          item.ins[s] = near_nop();
        end else begin
          do begin
            kind = $urandom_range(0, NUM_KINDS - 2);
          end while (careful && !kind_fits(
              kind, s
          ));
          item.ins[s] = random_ins(kind);
        end
      end
      item.fe.cw[s] = encode39(item.ins[s].word);
      if (allow_faults && $urandom_range(0, 39) == 0) begin
        int first_bit;
        int second_bit;
        first_bit = $urandom_range(0, 38);
        item.fe.cw[s][first_bit] = !item.fe.cw[s][first_bit];
        item.flips[s] = 1;
        if ($urandom_range(0, 2) == 0) begin
          do begin
            second_bit = $urandom_range(0, 38);
          end while (second_bit == first_bit);
          item.fe.cw[s][second_bit] = !item.fe.cw[s][second_bit];
          item.flips[s] = 2;
        end
      end
    end
    if (allow_faults && $urandom_range(0, 49) == 0) begin
      item.fe.fetch_fault = 1;
    end
    return item;
  endfunction

  function automatic item_t make_item(word_t pc, ins_t ops[MAX_SLOTS]);
    /*verilator no_inline_task*/
    item_t item;
    item.fe    = '0;
    item.fe.pc = pc;
    for (int s = 0; s < MAX_SLOTS; s++) begin
      item.ins[s]   = ops[s];
      item.flips[s] = 0;
      if (s < NUM_SLOTS) begin
        item.fe.cw[s] = encode39(ops[s].word);
      end
    end
    return item;
  endfunction

  function automatic void all_nops(ref ins_t ops[MAX_SLOTS]);
    for (int s = 0; s < MAX_SLOTS; s++) begin
      ops[s] = ins_nop();
    end
  endfunction

  // Offer one bundle to D, then leave the port idle
  task automatic send(item_t item, mode_e mode_now, bit do_model = 1);
    bit taken;
    if (do_model) begin
      predict(item, mode_now);
    end
    taken = 0;
    while (!taken) begin
      @(negedge clk);
      fe_valid              = 1'b1;
      fe_bundle             = item.fe;
      fe_bundle.mode        = mode_now;
      fe_bundle.mode_parity = ^mode_now;
      fe_bundle.flag_parity = ^{fe_bundle.is_nop, fe_bundle.uclass, fe_bundle.fetch_fault};
      taken                 = de_ready;
      @(posedge clk);
    end
    @(negedge clk);
    fe_valid = 1'b0;
  endtask

  // Offer several bundles back to back
  task automatic send_stream(item_t items[$], mode_e mode_now);
    foreach (items[i]) begin
      predict(items[i], mode_now);
    end
    foreach (items[i]) begin
      bit taken;
      taken = 0;
      while (!taken) begin
        if (i == 0) begin
          @(negedge clk);
        end
        fe_valid              = 1'b1;
        fe_bundle             = items[i].fe;
        fe_bundle.mode        = mode_now;
        fe_bundle.mode_parity = ^mode_now;
        fe_bundle.flag_parity = ^{fe_bundle.is_nop, fe_bundle.uclass, fe_bundle.fetch_fault};
        taken                 = de_ready;
        @(negedge clk);
      end
    end
    fe_valid = 1'b0;
  endtask

  task automatic drain(int cycles = 20);
    int waited;
    waited = 0;
    while (expected.size() != 0 && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    repeat (cycles) @(negedge clk);
    if (expected.size() != 0) begin
      fail($sformatf("%0d groups never issued", expected.size()));
      expected.delete();
    end
  endtask

  // Observe RR, ready and the correction port each cycle
  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      if (random_waits) begin
        hold_rr    = $urandom_range(0, 99) < hold_percent;
        pipe_empty = $urandom_range(0, 3) != 0;
        sb_stall   = $urandom_range(0, 4) == 0;
      end
      #1;
      if (rr[0].valid && !hold_rr && !kill_rr) begin
        compare(rr);
        group_cycle.push_back(cycle);
      end
      if (split_second) begin
        second_cycle.push_back(cycle);
        if (fe_valid && de_ready) begin
          fail("front end advanced while a second group issued");
        end
      end
      if (fe_valid && de_ready && !kill_d) begin
        transfer_cycle.push_back(cycle);
      end
      if (fix_valid) begin
        seen_fix.push_back(fix_addr);
      end
    end
  end

  task automatic check_fixes();
    if (seen_fix.size() != expected_fix.size()) begin
      fail($sformatf(
           "%0d ITCM corrections requested, %0d expected", seen_fix.size(), expected_fix.size()));
    end else begin
      foreach (seen_fix[i]) begin
        if (seen_fix[i] != expected_fix[i]) begin
          fail($sformatf(
               "ITCM correction %0d at %08h, expected %08h", i, seen_fix[i], expected_fix[i]));
        end
      end
    end
    seen_fix.delete();
    expected_fix.delete();
  endtask

  task automatic quiet();
    random_waits = 0;
    hold_rr      = 0;
    pipe_empty   = 1;
    sb_stall     = 0;
    kill_d       = 0;
    kill_rr      = 0;
  endtask

  // Random bundles in every mode, with stalls, holds and code errors
  task automatic run_random();
    mode_e modes[4] = '{MODE_OFF, MODE_OPPORTUNISTIC, MODE_MANDATORY, mode_e'(2'd3)};
    seen_rule   = 0;
    seen_fatal  = 0;
    seen_ecc    = 0;
    seen_fault  = 0;
    seen_split  = 0;
    seen_not_last = 0;
    seen_resume = 0;
    seen_system = 0;
    foreach (modes[k]) begin
      item_t items[$];
      int    start_count;
      start_count = compared;
      mode = modes[k];
      for (int n = 0; n < 300; n++) begin
        items.push_back(random_item($urandom_range(20, 70), 1));
      end
      random_waits = 1;
      hold_percent = 20;
      send_stream(items, mode);
      drain();
      quiet();
      check_fixes();
      $display("[%s] random mode %0d: %0d groups compared", NAME, modes[k], compared - start_count);
    end

    // Refuse a random run that never reached a case
    $display(
        "[%s] random bundles: %0d rule exceptions, %0d double errors, %0d corrected, %0d fetch faults, %0d splits, %0d resumes, %0d serialized, %0d overwritten writers",
        NAME, seen_rule, seen_fatal, seen_ecc, seen_fault, seen_split, seen_resume, seen_system,
        seen_not_last);
    if (seen_rule == 0 || seen_fatal == 0 || seen_ecc == 0 || seen_fault == 0
        || seen_resume == 0 || seen_system == 0 || seen_not_last == 0
        || (SCHEME == SCHEME_PAIRED && seen_split == 0)) begin
      fail("random bundles missed a case");
    end
  endtask

  // Directed bundle-rule cases, each with its lowest offending slot
  task automatic rule_case(ins_t ops[MAX_SLOTS], int pc_slot, mode_e mode_now, int expected_slot,
                           string label);
    item_t item;
    quiet();
    mode = mode_now;
    item = make_item(word_t'(32'h2000 + 4 * pc_slot), ops);
    send(item, mode_now);
    drain(2);
    if (model_violation != expected_slot) begin
      fail($sformatf(
           "rule case %s: model finds slot %0d, case expects %0d",
           label,
           model_violation,
           expected_slot
           ));
    end
  endtask

  task automatic run_rules();
    ins_t ops  [MAX_SLOTS];
    int   last;
    last = NUM_SLOTS - 1;

    // Rule 1, reader side, and a slot reading its own destination
    all_nops(ops);
    ops[0]    = ins_r("add", FU_ALU, OP_ADD, 0, 0, 5, 1, 2);
    ops[last] = ins_r("add", FU_ALU, OP_ADD, 0, 0, 6, 5, 6);
    rule_case(ops, 0, MODE_OFF, last, "reader after writer");
    all_nops(ops);
    ops[0]    = ins_r("add", FU_ALU, OP_ADD, 0, 0, 6, 5, 2);
    ops[last] = ins_r("add", FU_ALU, OP_ADD, 0, 0, 5, 3, 3);
    rule_case(ops, 0, MODE_MANDATORY, 0, "reader before writer");
    all_nops(ops);
    ops[0]    = ins_r("add", FU_ALU, OP_ADD, 0, 0, 5, 5, 5);
    ops[last] = ins_r("add", FU_ALU, OP_ADD, 0, 0, 0, 3, 3);
    ops[1]    = ins_r("add", FU_ALU, OP_ADD, 0, 0, 7, 0, 0);
    rule_case(ops, 0, MODE_OFF, -1, "own destination and x0");
    all_nops(ops);
    ops[0] = ins_mac("mac", OP_MAC, 'h00, 2, 3, 4);
    ops[1] = ins_mac("mac", OP_MAC, 'h00, 2, 5, 6);
    rule_case(ops, 0, MODE_OFF, 0, "two accumulates");
    all_nops(ops);
    ops[0] = ins_mac("mac", OP_MAC, 'h00, 2, 3, 4);
    ops[1] = ins_mac("mac", OP_MAC, 'h00, 3, 5, 6);
    rule_case(ops, 0, MODE_OFF, -1, "accumulates into two accumulators");
    all_nops(ops);
    ops[0]    = ins_r("add", FU_ALU, OP_ADD, 0, 0, 5, 1, 2);
    ops[last] = ins_r("add", FU_ALU, OP_ADD, 0, 0, 6, 5, 6);
    rule_case(ops, last, MODE_OFF, -1, "writer before the resume slot");

    // Rule 3, control and system operations in the last slot only
    all_nops(ops);
    ops[0] = ins_branch("beq", OP_BEQ, 0, 1, 2, 64);
    rule_case(ops, 0, MODE_MANDATORY, 0, "branch in slot 0");
    all_nops(ops);
    ops[last] = ins_jal(1, 128);
    rule_case(ops, 0, MODE_MANDATORY, -1, "jump in the last slot");
    all_nops(ops);
    ops[0] = ins_csr("csrrs", OP_CSRRS, 2, 1, 0, 'hb00);
    rule_case(ops, 0, MODE_OFF, 0, "csr in slot 0");

    // Rule 4, memory slots
    all_nops(ops);
    ops[last] = ins_load("lw", OP_LW, 2, 3, 4, 0);
    rule_case(ops, 0, MODE_OFF,
              (SCHEME == SCHEME_PAIRED && NUM_SLOTS == 2) || NUM_SLOTS > 2 ? last : -1,
              "load in the last slot");
    all_nops(ops);
    ops[1] = ins_store("sw", OP_SW, 2, 3, 4, 0);
    rule_case(ops, 0, MODE_OFF, (SCHEME == SCHEME_PAIRED && NUM_SLOTS == 2) ? 1 : -1,
              "store in slot 1");

    // Rule 5, multiply slots
    all_nops(ops);
    ops[last] = ins_r("div", FU_DIV, OP_DIV, 1, 4, 3, 4, 5);
    rule_case(ops, 0, MODE_OFF, is_multiply_slot(last) ? -1 : last, "divide in the last slot");
    all_nops(ops);
    ops[NUM_PAIRS] = ins_dsp3("mulq15", FU_MUL, OP_MULQ15, 'h10, 3, 4, 5);
    rule_case(ops, 0, MODE_OFF, is_multiply_slot(NUM_PAIRS
              ) || NUM_PAIRS >= NUM_SLOTS ? -1 : NUM_PAIRS, "multiply in slot H");
    $display("[%s] bundle-rule cases done", NAME);
  endtask

  // Consecutive groups for a stream with no hazards
  task automatic run_throughput(mode_e mode_now, bit upper, string label);
    item_t items[$];
    ins_t  ops[MAX_SLOTS];
    int    groups;
    bit    gap;
    quiet();
    mode = mode_now;
    group_cycle.delete();
    second_cycle.delete();
    for (int n = 0; n < 8; n++) begin
      all_nops(ops);
      ops[0] = ins_r("add", FU_ALU, OP_ADD, 0, 0, 1 + n, 20, 21);
      if (upper) begin
        ops[NUM_SLOTS-1] = ins_r("or", FU_ALU, OP_OR, 0, 6, 10 + n, 22, 23);
      end
      items.push_back(make_item(word_t'(n * BUNDLE_BYTES), ops));
    end
    groups = (SCHEME == SCHEME_PAIRED && mode_now == MODE_MANDATORY && upper) ? 16 : 8;
    send_stream(items, mode_now);
    drain(4);
    gap = 0;
    for (int i = 1; i < group_cycle.size(); i++) begin
      if (group_cycle[i] != group_cycle[i-1] + 1) begin
        gap = 1;
      end
    end
    if (group_cycle.size() != groups || gap) begin
      fail($sformatf("%s: %0d groups in cycles %p", label, group_cycle.size(), group_cycle));
    end
    if (second_cycle.size() != ((SCHEME == SCHEME_PAIRED && mode_now == MODE_MANDATORY && upper)
                                ? 8 : 0)) begin
      fail($sformatf("%s: %0d second groups", label, second_cycle.size()));
    end
    $display("[%s] %s: %0d groups in %0d cycles", NAME, label, group_cycle.size(),
             group_cycle.size() == 0 ? 0 : group_cycle[$] - group_cycle[0] + 1);
  endtask

  // One stall cycle after a late result, none after an ALU result
  task automatic interlock_case(ins_t producer, int producer_slot, ins_t consumer,
                                int consumer_slot, mode_e mode_now, int expected_gap, string label);
    item_t items[$];
    ins_t  ops[MAX_SLOTS];
    int    groups;
    quiet();
    mode = mode_now;
    group_cycle.delete();
    all_nops(ops);
    ops[producer_slot] = producer;
    items.push_back(make_item(32'h100, ops));
    groups = expected.size();
    predict(items[0], mode_now);
    groups = expected.size() - groups;
    expected.delete();
    all_nops(ops);
    ops[consumer_slot] = consumer;
    items.push_back(make_item(32'h100 + BUNDLE_BYTES, ops));
    send_stream(items, mode_now);
    drain(4);
    if (group_cycle.size() < groups + 1) begin
      fail($sformatf("interlock %s: only %0d groups", label, group_cycle.size()));
    end else if (group_cycle[groups] - group_cycle[groups-1] != expected_gap + 1) begin
      fail($sformatf(
           "interlock %s: consumer %0d cycles after producer, expected %0d",
           label,
           group_cycle[groups] - group_cycle[groups-1],
           expected_gap + 1
           ));
    end
  endtask

  task automatic run_interlock();
    ins_t  lw5;
    ins_t  mul5;
    ins_t  accrd5;
    ins_t  mulq5;
    ins_t  add5;
    ins_t  read5;
    ins_t  read5b;
    ins_t  read6;
    ins_t  mac5;
    ins_t  acc_writer;
    int    late_slot;
    mode_e split_mode;
    lw5        = ins_load("lw", OP_LW, 2, 5, 9, 16);
    mul5       = ins_r("mul", FU_MUL, OP_MUL, 1, 0, 5, 9, 10);
    accrd5     = ins_accrd("accrd", OP_ACCRD, 'h08, 5, 1, 3);
    mulq5      = ins_dsp3("mulq31", FU_MUL, OP_MULQ31, 'h11, 5, 9, 10);
    add5       = ins_r("add", FU_ALU, OP_ADD, 0, 0, 5, 9, 10);
    read5      = ins_r("add", FU_ALU, OP_ADD, 0, 0, 11, 12, 5);
    read5b     = ins_store("sw", OP_SW, 2, 5, 12, 0);
    read6      = ins_r("add", FU_ALU, OP_ADD, 0, 0, 11, 12, 6);
    mac5       = ins_mac("mac", OP_MAC, 'h00, 1, 5, 12);
    acc_writer = ins_mac("mac", OP_MAC, 'h00, 1, 13, 14);

    interlock_case(lw5, 0, read5, NUM_SLOTS - 1, MODE_OFF, 1, "load to add");
    interlock_case(lw5, 0, read5b, 0, MODE_OFF, 1, "load to store data");
    interlock_case(mul5, 1, read5, 0, MODE_OFF, 1, "mul to add");
    interlock_case(accrd5, 0, mac5, 1, MODE_OFF, 1, "accrd to mac");
    interlock_case(mulq5, 0, read5, 0, MODE_OFF, 1, "mulq31 to add");
    interlock_case(add5, 0, read5, 0, MODE_OFF, 0, "add to add");
    interlock_case(lw5, 0, read6, 0, MODE_OFF, 0, "unrelated register");
    interlock_case(acc_writer, 0, ins_accrd("accrd", OP_ACCRD, 'h08, 7, 1, 0), 0, MODE_OFF, 0,
                   "accumulator operand");
    interlock_case(lw5, 0, read5, 0, MODE_MANDATORY, 1, "load to add, mandatory");

    // Count a split producer's results at its last group
    late_slot  = (SCHEME == SCHEME_PAIRED) ? NUM_PAIRS : 1;
    split_mode = MODE_MANDATORY;
    interlock_case(mul5, late_slot, read5, 0, split_mode, 1, "upper-slot multiply");
    interlock_case(lw5, 0, ins_r("add", FU_ALU, OP_ADD, 0, 0, 11, 12, 5), NUM_SLOTS - 1, split_mode,
                   1, "load to upper-slot reader");
    $display("[%s] interlock cases done", NAME);
  endtask

  // Serializing bundles wait for an empty pipe
  task automatic run_serialize();
    ins_t  ops[MAX_SLOTS];
    item_t item;
    int    start;
    quiet();
    mode       = MODE_MANDATORY;
    pipe_empty = 0;
    group_cycle.delete();
    all_nops(ops);
    ops[0]           = ins_r("add", FU_ALU, OP_ADD, 0, 0, 3, 4, 5);
    ops[NUM_SLOTS-1] = ins_csr("csrrw", OP_CSRRW, 1, 6, 7, 'h340);
    item             = make_item(32'h400, ops);
    start            = cycle;
    send(item, mode);
    repeat (6) @(negedge clk);
    if (group_cycle.size() != 0) begin
      fail("serializing bundle issued with a busy pipe");
    end
    pipe_empty = 1;
    drain(4);
    if (group_cycle.size() == 0 || group_cycle[0] < start + 6) begin
      fail("serializing bundle did not wait for the pipe");
    end

    // Leave ordinary bundles alone
    pipe_empty = 0;
    group_cycle.delete();
    all_nops(ops);
    ops[0] = ins_r("add", FU_ALU, OP_ADD, 0, 0, 3, 4, 5);
    send(make_item(32'h500, ops), mode);
    drain(2);
    if (group_cycle.size() != 1) begin
      fail("ordinary bundle waited for an empty pipe");
    end
    pipe_empty = 1;
    $display("[%s] serialization cases done", NAME);
  endtask

  // A group holding a store waits while the store buffer is full
  task automatic run_store_stall();
    ins_t ops[MAX_SLOTS];
    quiet();
    mode     = MODE_OFF;
    sb_stall = 1;
    group_cycle.delete();
    all_nops(ops);
    ops[0] = ins_store("sw", OP_SW, 2, 3, 4, 8);
    send(make_item(32'h600, ops), mode);
    repeat (5) @(negedge clk);
    if (group_cycle.size() != 0) begin
      fail("store issued while the store buffer stalls");
    end
    sb_stall = 0;
    drain(2);
    sb_stall = 1;
    group_cycle.delete();
    all_nops(ops);
    ops[0] = ins_load("lw", OP_LW, 2, 3, 4, 8);
    send(make_item(32'h700, ops), mode);
    drain(2);
    if (group_cycle.size() != 1) begin
      fail("load waited on the store buffer");
    end
    sb_stall = 0;
    $display("[%s] store-buffer stall cases done", NAME);
  endtask

  // Kill a split bundle between its groups and check the next bundle starts clean
  task automatic run_kill();
    ins_t  ops  [MAX_SLOTS];
    item_t item;
    quiet();
    mode = MODE_MANDATORY;
    all_nops(ops);
    ops[0]           = ins_r("add", FU_ALU, OP_ADD, 0, 0, 3, 4, 5);
    ops[NUM_SLOTS-1] = ins_r("add", FU_ALU, OP_ADD, 0, 0, 6, 7, 8);
    item             = make_item(32'h800, ops);
    predict(item, mode);
    if (SCHEME == SCHEME_PAIRED) begin
      void'(expected.pop_back());
    end
    group_cycle.delete();
    send(item, mode, 0);
    while (group_cycle.size() == 0) @(negedge clk);
    kill_d  = 1;
    kill_rr = 1;
    @(negedge clk);
    kill_d  = 0;
    kill_rr = 0;
    repeat (4) @(negedge clk);
    if (group_cycle.size() != 1) begin
      fail($sformatf("killed bundle issued %0d groups", group_cycle.size()));
    end
    if (!de_ready) begin
      fail("decode not ready after a kill");
    end
    send(make_item(32'h900, ops), mode);
    drain(2);
    $display("[%s] kill cases done", NAME);
  endtask

  // Kill a second group that waits in D
  task automatic run_kill_between();
    ins_t  ops  [MAX_SLOTS];
    item_t item;
    if (SCHEME != SCHEME_PAIRED) begin
      return;
    end
    quiet();
    mode = MODE_MANDATORY;
    all_nops(ops);
    ops[0]           = ins_r("add", FU_ALU, OP_ADD, 0, 0, 3, 4, 5);
    ops[NUM_SLOTS-1] = ins_r("add", FU_ALU, OP_ADD, 0, 0, 6, 7, 8);
    item             = make_item(32'hd00, ops);
    predict(item, mode);
    void'(expected.pop_back());
    group_cycle.delete();
    send(item, mode, 0);
    @(negedge clk);
    hold_rr = 1;
    @(negedge clk);
    kill_d = 1;
    @(negedge clk);
    kill_d  = 0;
    hold_rr = 0;
    repeat (3) @(negedge clk);
    if (group_cycle.size() != 1) begin
      fail($sformatf("kill between groups left %0d groups", group_cycle.size()));
    end
    send(make_item(32'he00, ops), mode);
    drain(2);
    $display("[%s] kill between groups done", NAME);
  endtask

  // A held producer in RR keeps the consumer one cycle behind
  task automatic run_interlock_hold();
    ins_t ops[MAX_SLOTS];
    item_t items[$];
    quiet();
    mode = MODE_OFF;
    group_cycle.delete();
    all_nops(ops);
    ops[0] = ins_load("lw", OP_LW, 2, 5, 9, 16);
    items.push_back(make_item(32'hf00, ops));
    all_nops(ops);
    ops[0] = ins_r("add", FU_ALU, OP_ADD, 0, 0, 11, 12, 5);
    items.push_back(make_item(32'hf00 + BUNDLE_BYTES, ops));
    fork
      send_stream(items, mode);
      begin
        while (!rr[0].valid) @(negedge clk);
        hold_rr = 1;
        repeat (3) @(negedge clk);
        hold_rr = 0;
      end
    join
    drain(4);
    if (group_cycle.size() != 2 || group_cycle[1] - group_cycle[0] != 2) begin
      fail($sformatf("held producer: groups in cycles %p", group_cycle));
    end
    $display("[%s] held producer interlock done", NAME);
  endtask

  // A mode write between two groups leaves the second group mandatory
  task automatic run_mode_change();
    ins_t  ops  [MAX_SLOTS];
    item_t item;
    quiet();
    mode = MODE_MANDATORY;
    all_nops(ops);
    ops[0]           = ins_r("add", FU_ALU, OP_ADD, 0, 0, 3, 4, 5);
    ops[NUM_SLOTS-1] = ins_r("add", FU_ALU, OP_ADD, 0, 0, 6, 7, 8);
    item             = make_item(32'ha00, ops);
    group_cycle.delete();
    send(item, MODE_MANDATORY);
    @(negedge clk);
    hold_rr = 1;
    mode    = MODE_OFF;
    repeat (2) @(negedge clk);
    hold_rr = 0;
    drain(2);
    mode = MODE_MANDATORY;
    $display("[%s] mode change cases done", NAME);
  endtask

  // One correction request for a bundle that waits in D
  task automatic run_fix_once();
    ins_t  ops  [MAX_SLOTS];
    item_t item;
    quiet();
    mode = MODE_MANDATORY;
    all_nops(ops);
    ops[NUM_SLOTS-1]            = ins_system("fence", OP_FENCE, 32'h0ff0_000f);
    item                        = make_item(32'hb00, ops);
    item.fe.cw[0][3]            = !item.fe.cw[0][3];
    item.flips[0]               = 1;
    item.fe.cw[NUM_SLOTS-1][35] = !item.fe.cw[NUM_SLOTS-1][35];
    item.flips[NUM_SLOTS-1]     = 1;
    pipe_empty                  = 0;
    send(item, mode);
    repeat (6) @(negedge clk);
    pipe_empty = 1;
    drain(2);
    check_fixes();

    // Compare the whole codeword, so a flipped NOP issues and a near NOP issues
    all_nops(ops);
    ops[1]            = near_nop();
    item              = make_item(32'hc00, ops);
    item.fe.cw[0][36] = !item.fe.cw[0][36];
    item.flips[0]     = 1;
    send(item, mode);
    drain(2);
    check_fixes();
    $display("[%s] correction and NOP codeword cases done", NAME);
  endtask

  // Random bundles with faulty pairs in every mode, against the reference maps and scan
  task automatic run_repair();
    mode_e modes[3] = '{MODE_OFF, MODE_OPPORTUNISTIC, MODE_MANDATORY};
    int    patterns;
    int    long_bundles;
    if (SCHEME != SCHEME_PAIRED || NUM_PAIRS < 2) begin
      return;
    end
    patterns     = 0;
    long_bundles = 0;
    seen_long    = 0;
    for (int pattern = 1; pattern < 2 ** NUM_PAIRS; pattern++) begin
      // Without pair 0 or pair 1 the core halts, so D never steers such a bundle
      if (pattern[0] && pattern[1]) begin
        continue;
      end
      quiet();
      faulty = NUM_PAIRS'(pattern);
      repeat (3) @(negedge clk);
      foreach (modes[k]) begin
        item_t items[$];
        int    start_count;
        start_count = compared;
        mode = modes[k];
        for (int n = 0; n < 60; n++) begin
          items.push_back(random_item($urandom_range(10, 60), 1));
        end
        random_waits = 1;
        hold_percent = 20;
        send_stream(items, mode);
        drain();
        quiet();
        check_fixes();
      end
      patterns++;
    end
    faulty = '0;
    repeat (3) @(negedge clk);
    long_bundles = seen_long;
    $display("[%s] re-pairing: %0d faulty-pair vectors in three modes, %0d bundles in three or more groups",
             NAME, patterns, long_bundles);
    if (patterns == 0 || long_bundles == 0) begin
      fail("re-pairing cases missed");
    end
  endtask

  // Map reload holds issue for two cycles, after a change of the vector and after a withhold
  task automatic run_map_reload();
    ins_t ops[MAX_SLOTS];
    bit   busy_seen[3];
    if (SCHEME != SCHEME_PAIRED) begin
      return;
    end
    quiet();
    for (int round = 0; round < 2; round++) begin
      @(negedge clk);
      if (round == 0) begin
        faulty = NUM_PAIRS'(1) << (NUM_PAIRS - 1);
      end else begin
        kill_d = 1;
      end
      for (int c = 0; c < 3; c++) begin
        #1;
        busy_seen[c] = u_dut.map_busy_main || u_dut.map_busy_shadow;
        @(negedge clk);
        kill_d = 0;
      end
      if (busy_seen[0] != 1 || busy_seen[1] != 1 || busy_seen[2] != 0) begin
        fail($sformatf("map reload %s: busy %0d%0d%0d, expected 110",
                       round == 0 ? "after a change" : "after a withhold", busy_seen[0],
                       busy_seen[1], busy_seen[2]));
      end
    end

    // Issue nothing while halted
    halt = 1;
    mode = MODE_OFF;
    group_cycle.delete();
    all_nops(ops);
    ops[0] = ins_r("add", FU_ALU, OP_ADD, 0, 0, 3, 4, 5);
    send(make_item(32'h1100, ops), MODE_OFF);
    repeat (6) @(negedge clk);
    if (group_cycle.size() != 0) begin
      fail("a group issued while halted");
    end
    // Restore the pairs before the halt ends, as the core never leaves a halt
    faulty = '0;
    repeat (3) @(negedge clk);
    halt = 0;
    drain(2);
    $display("[%s] map reload and halt cases done", NAME);
  endtask

  initial begin
    done_o       = 1'b0;
    errors       = 0;
    cycle        = 0;
    compared     = 0;
    fe_valid     = 1'b0;
    fe_bundle    = '0;
    faulty       = '0;
    halt         = 1'b0;
    mode         = MODE_MANDATORY;
    hold_percent = 0;
    quiet();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    $display("[%s] throughput", NAME);
    run_throughput(MODE_OFF, 1, "off, upper slots busy");
    run_throughput(MODE_OPPORTUNISTIC, 1, "opportunistic, upper slots busy");
    run_throughput(MODE_MANDATORY, 0, "mandatory, upper slots idle");
    run_throughput(MODE_MANDATORY, 1, "mandatory, upper slots busy");
    run_interlock();
    run_serialize();
    run_store_stall();
    run_kill();
    run_kill_between();
    run_interlock_hold();
    run_mode_change();
    run_rules();
    run_fix_once();
    run_random();
    run_map_reload();
    run_repair();
    $display("[%s] done, %0d errors", NAME, errors);
    done_o = 1'b1;
  end

endmodule
