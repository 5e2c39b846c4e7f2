// DMA beats into the ITCM rows

module cor_itcm_dma
  import cor_pkg::*;
  import cor_bus_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8,
    parameter int unsigned ITCM_BYTES = 128 * 1024,
    parameter int unsigned DEPTH = 2,
    localparam int unsigned ROWS = ITCM_BYTES / (4 * NUM_SLOTS),
    localparam int unsigned ROW_W = $clog2(ROWS)
) (
    input logic clk_i,
    // Assertions use the reset in their disable clause, which the linter counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Beats from the AXI slave
    input  logic      beat_valid_i,
    input  dma_beat_t beat_i,
    output logic      beat_ready_o,
    output logic      done_valid_o,
    output dma_done_t done_o,
    output logic      idle_o,

    // ITCM row port
    output logic                  req_o,
    output logic                  we_o,
    output logic                  lock_o,
    output logic  [    ROW_W-1:0] row_o,
    output logic  [NUM_SLOTS-1:0] columns_o,
    output cw32_t [NUM_SLOTS-1:0] wdata_o,
    input  logic                  gnt_i,
    input  cw32_t [NUM_SLOTS-1:0] rdata_i
);

  `include "cor_assert.svh"

  localparam int unsigned COLUMN_W = $clog2(NUM_SLOTS);
  localparam int unsigned WORD_SEL_W = $clog2(BEAT_WORDS);
  localparam int unsigned ROW_WORDS = (NUM_SLOTS < BEAT_WORDS) ? NUM_SLOTS : BEAT_WORDS;
  localparam int unsigned PARTS = BEAT_WORDS / ROW_WORDS;
  localparam int unsigned PART_W = (PARTS > 1) ? $clog2(PARTS) : 1;
  localparam int unsigned INDEX_W = BEAT_ADDR_W + WORD_SEL_W;

  typedef enum logic [1:0] {
    PART_ACCESS,
    PART_MERGE,
    PART_WRITE
  } part_state_e;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [COLUMN_W-1:0] column_t;

  dma_beat_t head;
  logic head_valid;
  logic head_pop;
  logic head_bad;
  logic full;

  // Beat being worked on, the queue head or a correction
  // The ITCM has no address fold, and the parity is checked on the queue head.
  /* verilator lint_off UNUSEDSIGNAL */
  dma_beat_t beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic beat_valid;
  logic beat_bad;

  part_state_e state_q;
  part_state_e state_d;
  logic [PART_W-1:0] part_q;
  logic [PART_W-1:0] part_d;
  logic [BEAT_WORDS-1:0] part_words;
  logic part_rmw;
  logic part_last;
  logic part_done;
  logic part_fail;
  logic [BEAT_WORDS-1:0] merge_bad;
  cw32_t [BEAT_WORDS-1:0] merged_d;
  cw32_t [BEAT_WORDS-1:0] merged_q;
  column_t [BEAT_WORDS-1:0] column;
  logic [ROW_W-1:0] part_row;
  logic err_q;
  logic err_d;

  logic [BEAT_WORDS-1:0] read_gnt_q;
  cw32_t [BEAT_WORDS-1:0] read_cw_q;
  cw32_t [BEAT_WORDS-1:0] read_cw;
  column_t [BEAT_WORDS-1:0] read_column_q;

  logic ret_valid_q;
  logic ret_write_q;
  logic ret_err_q;
  logic [BEAT_WORDS-1:0] ret_words_q;
  beat_addr_t ret_addr_q;

  // Correction of the words a read found correctable
  logic [BEAT_WORDS-1:0] read_corr;
  logic fix_valid_q;
  beat_addr_t fix_addr_q;
  logic [BEAT_WORDS-1:0] fix_words_q;
  dma_beat_t fix_beat;
  logic fix_claim;
  logic fix_done;
  logic fixing;
  logic fixing_d;

  // Queue incoming beats, the head is worked on
  cor_dma_fifo #(
      .DEPTH(DEPTH),
      .T    (dma_beat_t)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (beat_valid_i && beat_ready_o),
      .data_i (beat_i),
      .full_o (full),
      .pop_i  (head_pop),
      .data_o (head),
      .valid_o(head_valid),
      .count_o()
  );

  assign beat_ready_o = !full;
  assign idle_o = !head_valid && !ret_valid_q;

  // Drop a beat that fails parity, a read-modify-write in progress included
  assign head_bad = head_valid && dma_beat_parity(head) != head.par;

  // Rewrite corrected words as a read-modify-write without strobes, between two beats
  // The merge reads the words afresh under the lock and leaves an uncorrectable word alone. A
  // flipped correction address or word mask only rewrites other words with their own values.
  always_comb begin
    fix_beat           = '0;
    fix_beat.write     = 1'b1;
    fix_beat.addr      = fix_addr_q;
    fix_beat.fold_addr = fix_addr_q;
    fix_beat.words     = fix_words_q;
    fix_beat.par       = dma_beat_parity(fix_beat);
  end

  assign fix_claim  = fix_valid_q && !fixing && state_q == PART_ACCESS && part_q == '0;
  assign beat       = fixing ? fix_beat : head;
  assign beat_valid = fixing || (head_valid && !fix_claim);
  assign beat_bad   = !fixing && head_bad && !fix_claim;

  // Split the beat into the rows it covers, one access each
  for (genvar k = 0; k < BEAT_WORDS; k++) begin : g_word
    // Only the flags of the checks and the data are used.
    /* verilator lint_off UNUSEDSIGNAL */
    cor_secded_pkg::secded32_res_t old_res;
    cor_secded_pkg::secded32_res_t new_res;
    index_t index;
    /* verilator lint_on UNUSEDSIGNAL */

    assign index = {beat.addr, WORD_SEL_W'(k)};
    assign column[k] = index[COLUMN_W-1:0];
    assign part_words[k] = beat.words[k] && (PART_W'(k / ROW_WORDS) == part_q || PARTS == 1);

    // Merge the new bytes over the corrected old word
    assign old_res = cor_secded_pkg::secded39_check(rdata_i[column[k]]);
    assign new_res = cor_secded_pkg::secded39_check(beat.wdata[k]);
    assign merge_bad[k] = part_words[k] && (old_res.fatal || new_res.fatal);
    assign merged_d[k] = cor_secded_pkg::secded39_encode(
        merge_strobed(old_res.data, new_res.data, beat.wstrb[k])
    );
  end

  always_comb begin
    index_t first;
    first = {beat.addr, WORD_SEL_W'(0)} + index_t'(32'(part_q) * ROW_WORDS);
    part_row = ROW_W'(first >> COLUMN_W);
  end

  always_comb begin
    part_rmw = 1'b0;
    for (int unsigned k = 0; k < BEAT_WORDS; k++) begin
      part_rmw |= beat.write && part_words[k] && beat.wstrb[k] != '1;
    end
  end

  assign part_last = PARTS == 1 || part_q == PART_W'(PARTS - 1);
  assign part_fail = state_q == PART_MERGE && |merge_bad;

  // Read, merge and write a row, or access it once
  always_comb begin
    state_d   = state_q;
    part_done = 1'b0;
    unique case (state_q)
      PART_ACCESS: begin
        if (beat_valid && !beat_bad && part_words == '0) begin
          part_done = 1'b1;
        end else if (beat_valid && gnt_i) begin
          if (part_rmw) begin
            state_d = PART_MERGE;
          end else begin
            part_done = 1'b1;
          end
        end
      end
      PART_MERGE: begin
        state_d   = (part_fail || beat_bad) ? PART_ACCESS : PART_WRITE;
        part_done = part_fail;
      end
      PART_WRITE: begin
        if (beat_bad) begin
          state_d = PART_ACCESS;
        end else if (gnt_i) begin
          state_d   = PART_ACCESS;
          part_done = 1'b1;
        end
      end
      default: state_d = PART_ACCESS;
    endcase
  end

  assign head_pop = !fixing && ((part_done && part_last) || beat_bad);
  assign fix_done = fixing && part_done && part_last;
  assign fixing_d = fixing ? !fix_done : fix_claim;

  // Drive the row port
  always_comb begin
    req_o     = 1'b0;
    we_o      = 1'b0;
    lock_o    = state_q != PART_ACCESS;
    row_o     = part_row;
    columns_o = '0;
    wdata_o   = '0;
    for (int unsigned k = 0; k < BEAT_WORDS; k++) begin
      if (part_words[k]) begin
        columns_o[column[k]] = 1'b1;
        wdata_o[column[k]]   = (state_q == PART_WRITE) ? merged_q[k] : beat.wdata[k];
      end
    end
    if (state_q == PART_ACCESS) begin
      req_o = beat_valid && !beat_bad && part_words != '0;
      we_o  = beat.write && !part_rmw;
    end else if (state_q == PART_WRITE) begin
      req_o = !beat_bad;
      we_o  = 1'b1;
    end
  end

  assign part_d = (head_pop || fix_done) ? '0 : part_q + PART_W'(part_done);
  assign err_d  = (head_pop || fix_done) ? 1'b0 : (err_q || part_fail);

  // Hold the state, the row part, the error and the correction flag three times, because a
  // flip there writes a stale merge, writes a word into the other row or answers a failed merge
  // with OKAY
  logic [$bits(part_state_e)-1:0] state_vote;

  cor_tmr_hold #(
      .WIDTH($bits(part_state_e) + PART_W + 2),
      .RESET({PART_ACCESS, PART_W'(0), 2'b00})
  ) u_state (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   ({state_d, part_d, err_d, fixing_d}),
      .q_o   ({state_vote, part_q, err_q, fixing})
  );

  assign state_q = part_state_e'(state_vote);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_gnt_q  <= '0;
      ret_valid_q <= 1'b0;
    end else begin
      read_gnt_q <= (state_q == PART_ACCESS && gnt_i && !beat.write && !beat_bad) ? part_words : '0;
      ret_valid_q <= head_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == PART_MERGE) begin
      merged_q <= merged_d;
    end
    for (int unsigned k = 0; k < BEAT_WORDS; k++) begin
      read_cw_q[k] <= read_cw[k];
      if (state_q == PART_ACCESS && gnt_i) begin
        read_column_q[k] <= column[k];
      end
    end
    if (head_pop) begin
      ret_write_q <= beat.write;
      ret_err_q   <= err_q || part_fail || beat_bad;
      ret_words_q <= beat.words;
      ret_addr_q  <= beat.addr;
    end
  end

  // Take each read word in the cycle after its grant
  for (genvar k = 0; k < BEAT_WORDS; k++) begin : g_read
    assign read_cw[k] = read_gnt_q[k] ? rdata_i[read_column_q[k]] : read_cw_q[k];
  end

  // Check the read words and answer the beat
  // Only the data and the uncorrectable flag of each check are used.
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    cor_secded_pkg::secded32_res_t res;
    done_valid_o = ret_valid_q;
    done_o       = '0;
    done_o.write = ret_write_q;
    done_o.err   = ret_err_q;
    read_corr    = '0;
    for (int unsigned k = 0; k < BEAT_WORDS; k++) begin
      res = cor_secded_pkg::secded39_check(read_cw[k]);
      if (!ret_write_q && ret_words_q[k]) begin
        done_o.rdata[XLEN*k+:XLEN] = res.data;
        done_o.err = done_o.err || res.fatal;
        read_corr[k] = res.err && !res.fatal;
      end
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Take one correction at a time, a later read of the other words asks again
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fix_valid_q <= 1'b0;
    end else if (fix_done) begin
      fix_valid_q <= 1'b0;
    end else if (ret_valid_q && !ret_err_q && |read_corr) begin
      fix_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!fix_valid_q) begin
      fix_addr_q  <= ret_addr_q;
      fix_words_q <= read_corr;
    end
  end

  `COR_ASSERT(merge_keeps_beat, state_q != PART_ACCESS |-> beat_valid)
  `COR_ASSERT(fix_between_beats, fix_claim |-> !req_o)
  `COR_ASSERT(write_follows_merge, state_q == PART_WRITE |-> $past(state_q)
                                   inside {PART_MERGE, PART_WRITE})
  `COR_ASSERT(beat_row_in_range, beat_valid |-> 32'(part_row) < ROWS)
  `COR_ASSERT_KNOWN(done_known, done_valid_o)

endmodule
