// Self-test pattern, expected-value and signature blocks against the model

`timescale 1ns / 1ps

module tb_selftest_blocks_build
  import cor_pkg::*;
  import cor_sys_pkg::*;
  import cor_selftest_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8,
    parameter scheme_e SCHEME = SCHEME_PAIRED,
    parameter string NAME = "p8"
) (
    output bit finished,
    output int errors
);

  localparam int unsigned NUM_LANES = (SCHEME == SCHEME_PAIRED) ? NUM_SLOTS : 2 * NUM_SLOTS;
  localparam int unsigned NUM_PAIRS = NUM_LANES / 2;
  localparam int unsigned NUM_MEM = (SCHEME == SCHEME_PAIRED && NUM_SLOTS == 2) ? 1 : 2;
  localparam int unsigned NUM_WR = (SCHEME == SCHEME_PAIRED) ? NUM_LANES : NUM_SLOTS;
  localparam int unsigned NUM_MAC = (NUM_PAIRS == 1) ? 2 : 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Pattern block
  pattern_t pattern;
  logic [1:0] pair;
  logic [NUM_PAIRS-1:0] active;
  word_t base_pc;
  word_t pattern_pc;
  ck_rec_t [NUM_LANES-1:0] test_rec;
  logic [NUM_PAIRS-1:0] pick;
  logic forced;
  logic stray;
  logic pc_flip;
  logic loop_flip;
  logic [NUM_PAIRS-1:0] compared_flip;
  logic [NUM_PAIRS-1:0] mismatch_set;
  logic ck_fail_flip;
  logic irq_valid;
  irq_id_t irq_source;
  logic irq_hold;
  priv_e priv;
  word_t mtvec;
  word_t mepc;
  loop_regs_t loop;

  cor_selftest_pattern #(
      .NUM_SLOTS(NUM_SLOTS),
      .SCHEME   (SCHEME),
      .NUM_LANES(NUM_LANES),
      .NUM_PAIRS(NUM_PAIRS)
  ) u_pattern (
      .pattern_i      (pattern),
      .pair_i         (pair),
      .active_i       (active),
      .base_pc_i      (base_pc),
      .pattern_pc_o   (pattern_pc),
      .test_rec_o     (test_rec),
      .pick_o         (pick),
      .forced_o       (forced),
      .stray_o        (stray),
      .pc_flip_o      (pc_flip),
      .loop_flip_o    (loop_flip),
      .compared_flip_o(compared_flip),
      .mismatch_set_o (mismatch_set),
      .ck_fail_flip_o (ck_fail_flip),
      .irq_valid_o    (irq_valid),
      .irq_source_o   (irq_source),
      .irq_hold_o     (irq_hold),
      .priv_o         (priv),
      .mtvec_o        (mtvec),
      .mepc_o         (mepc),
      .loop_o         (loop)
  );

  // Expected-value block, driven from the pattern's records once they match the model's
  logic want_stray;
  logic [NUM_PAIRS-1:0] want_pick;
  logic want_forced;
  logic want_loop_flip;
  logic [NUM_PAIRS-1:0] want_mismatch_set;
  priv_e want_priv;
  capture_t expected;

  cor_selftest_expect #(
      .NUM_LANES(NUM_LANES),
      .NUM_PAIRS(NUM_PAIRS),
      .NUM_MEM  (NUM_MEM),
      .NUM_WR   (NUM_WR),
      .NUM_MAC  (NUM_MAC)
  ) u_expect (
      .kind_i        (pattern.kind),
      .pos_i         (pattern.pos),
      .test_rec_i    (test_rec),
      .stray_i       (want_stray),
      .pick_i        (want_pick),
      .forced_i      (want_forced),
      .loop_flip_i   (want_loop_flip),
      .mismatch_set_i(want_mismatch_set),
      .priv_i        (want_priv),
      .expected_o    (expected)
  );

  // Signature block
  logic capture;
  observe_t observed;
  logic step;
  logic clear;
  word_t sig_base;
  logic sig_pc_flip;
  logic [SIG_W-1:0] sig_expected;
  logic [SIG_W-1:0] signature;
  logic match;

  cor_selftest_signature u_signature (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .capture_i  (capture),
      .observed_i (observed),
      .step_i     (step),
      .clear_i    (clear),
      .base_pc_i  (sig_base),
      .pc_flip_i  (sig_pc_flip),
      .expected_i (sig_expected),
      .signature_o(signature),
      .match_o    (match)
  );

  // Fields of a vector line
  int kind;
  int pos;
  word_t seed;
  word_t v_records;
  word_t v_pattern_pc;
  logic [NUM_PAIRS-1:0] v_pick;
  int v_forced;
  int v_stray;
  int v_pc_flip;
  int v_loop_flip;
  logic [NUM_PAIRS-1:0] v_compared_flip;
  logic [NUM_PAIRS-1:0] v_mismatch_set;
  int v_ck_fail_flip;
  int v_irq_valid;
  irq_id_t v_irq_source;
  int v_irq_hold;
  int v_priv;
  word_t v_mtvec;
  word_t v_mepc;
  loop_regs_t v_loop;
  capture_t v_capture;
  observe_t v_observed;
  logic [SIG_W-1:0] v_signature;

  function automatic void check(string what, logic [1023:0] seen, logic [1023:0] want);
    if (seen !== want) begin
      if (errors < 20) begin
        $display("%m: %s %s class %0d position %0d: expected %0h, seen %0h", NAME, what, kind, pos,
                 want, seen);
      end
      errors++;
    end
  endfunction

  // Compact the records word by word, lane 0 first, as the model does
  function automatic word_t compact(ck_rec_t [NUM_LANES-1:0] records);
    logic [REC_WORDS*XLEN-1:0] bits;
    word_t result;
    result = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      bits = (REC_WORDS * XLEN)'(records[l]);
      for (int w = 0; w < REC_WORDS; w++) begin
        result = misr_step(result, bits[w*XLEN+:XLEN]);
      end
    end
    return result;
  endfunction

  int file;
  int vectors;
  int runs;
  string tag;
  string folder;
  int unsigned run_pair;
  logic [3:0] run_active;
  word_t run_base;

  initial begin
    errors = 0;
    finished = 1'b0;
    capture = 1'b0;
    step = 1'b0;
    clear = 1'b0;
    observed = '0;
    sig_base = '0;
    sig_pc_flip = 1'b0;
    sig_expected = '0;
    pattern = '0;
    pair = '0;
    active = '1;
    base_pc = '0;
    want_stray = 1'b0;
    want_pick = '0;
    want_forced = 1'b0;
    want_loop_flip = 1'b0;
    want_mismatch_set = '0;
    want_priv = PRIV_U;
    vectors = 0;
    runs = 0;
    if (!$value$plusargs("vectors=%s", folder)) folder = "dv/tests/cases/selftest_vectors";
    file = $fopen({folder, "/vectors_", NAME, ".txt"}, "r");
    if (file == 0) begin
      $display("%m: cannot read %s/vectors_%s.txt", folder, NAME);
      errors++;
      finished = 1'b1;
    end else begin
      repeat (2) @(posedge clk);
      #1 rst_n = 1'b1;
      while ($fscanf(file, " %s", tag) == 1) begin
        if (tag == "#") begin
          // Skip the header
          void'($fgets(tag, file));
        end else if (tag == "run") begin
          // Start a run with the signature cleared
          if ($fscanf(file, " %d %h %h", run_pair, run_active, run_base) != 3) begin
            $display("%m: %s cannot read a run line", NAME);
            errors++;
            break;
          end
          pair = 2'(run_pair);
          active = NUM_PAIRS'(run_active);
          base_pc = run_base;
          runs++;
          @(negedge clk);
          clear = 1'b1;
          @(negedge clk);
          clear = 1'b0;
          check("cleared signature", 1024'(signature), '0);
          $display("%m: %s run %0d, pair %0d, healthy pairs %b, bundle PC %08x", NAME, runs, pair,
                   active, base_pc);
        end else begin
          if ($fscanf(file, " %d %d %h %h %h %h %d %d %d %d %h %h %d %d %h %d %d %h %h %h %h %h %h",
                      kind, pos, seed, v_records, v_pattern_pc, v_pick, v_forced, v_stray, v_pc_flip,
                      v_loop_flip, v_compared_flip, v_mismatch_set, v_ck_fail_flip, v_irq_valid,
                      v_irq_source, v_irq_hold, v_priv, v_mtvec, v_mepc, v_loop, v_capture,
                      v_observed, v_signature) != 23) begin
            $display("%m: %s cannot read vector %0d", NAME, vectors);
            errors++;
            break;
          end
          vectors++;

          // Pattern records and gate inputs
          @(negedge clk);
          pattern = '{kind: class_e'(kind), pos: POS_W'(pos), seed: seed};
          #1;
          check("records", 1024'(compact(test_rec)), 1024'(v_records));
          check("bundle PC", 1024'(pattern_pc), 1024'(v_pattern_pc));
          check("pair under test", 1024'(pick), 1024'(v_pick));
          check("forced verdict", 1024'(forced), 1024'(v_forced));
          check("raised first slot", 1024'(stray), 1024'(v_stray));
          check("PC flip", 1024'(pc_flip), 1024'(v_pc_flip));
          check("loop flip", 1024'(loop_flip), 1024'(v_loop_flip));
          check("compared flip", 1024'(compared_flip), 1024'(v_compared_flip));
          check("mismatch set", 1024'(mismatch_set), 1024'(v_mismatch_set));
          check("fast verdict flip", 1024'(ck_fail_flip), 1024'(v_ck_fail_flip));
          check("interrupt request", 1024'(irq_valid), 1024'(v_irq_valid));
          check("interrupt source", 1024'(irq_source), 1024'(v_irq_source));
          check("interrupt hold", 1024'(irq_hold), 1024'(v_irq_hold));
          check("privilege", 1024'(priv), 1024'(v_priv));
          check("mtvec", 1024'(mtvec), 1024'(v_mtvec));
          check("mepc", 1024'(mepc), 1024'(v_mepc));
          check("loop registers", 1024'(loop), 1024'(v_loop));

          // Expected outcome
          want_stray = v_stray[0];
          want_pick = v_pick;
          want_forced = v_forced[0];
          want_loop_flip = v_loop_flip[0];
          want_mismatch_set = v_mismatch_set;
          want_priv = priv_e'(v_priv[0]);
          #1;
          check("expected capture", 1024'(expected), 1024'(v_capture));

          // Take the observed outputs, then fold them into the signature
          capture = 1'b1;
          observed = v_observed;
          @(negedge clk);
          capture = 1'b0;
          observed = '0;
          step = 1'b1;
          sig_base = v_pattern_pc;
          sig_pc_flip = v_pc_flip[0];
          sig_expected = v_signature;
          #1;
          check("signature match", 1024'(match), 1);
          sig_expected = v_signature ^ 32'h1;
          #1;
          check("signature mismatch", 1024'(match), 0);
          @(negedge clk);
          step = 1'b0;
          check("signature", 1024'(signature), 1024'(v_signature));
        end
      end
      $fclose(file);
      $display("%m: %s: %0d vectors in %0d runs, %0d errors", NAME, vectors, runs, errors);
      if (vectors == 0) begin
        $display("%m: %s has no vectors", NAME);
        errors++;
      end
      finished = 1'b1;
    end
  end

endmodule

// The large, small and 2-slot paired builds
module tb_selftest_blocks
  import cor_pkg::*;
;

  bit [2:0] finished;
  int errors[3];

  tb_selftest_blocks_build #(
      .NUM_SLOTS(8),
      .SCHEME   (SCHEME_PAIRED),
      .NAME     ("p8")
  ) u_paired_8 (
      .finished(finished[0]),
      .errors  (errors[0])
  );

  tb_selftest_blocks_build #(
      .NUM_SLOTS(4),
      .SCHEME   (SCHEME_DEDICATED),
      .NAME     ("d4")
  ) u_dedicated_4 (
      .finished(finished[1]),
      .errors  (errors[1])
  );

  tb_selftest_blocks_build #(
      .NUM_SLOTS(2),
      .SCHEME   (SCHEME_PAIRED),
      .NAME     ("p2")
  ) u_paired_2 (
      .finished(finished[2]),
      .errors  (errors[2])
  );

  initial begin
    int total;
    wait (finished == '1);
    total = errors.sum();
    if (total == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", total);
    $finish;
  end

endmodule
