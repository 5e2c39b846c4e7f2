// DMA beats into the DTCM banks

module cor_lsu_dma
  import cor_pkg::*;
  import cor_lsu_pkg::*;
  import cor_bus_pkg::*;
#(
    parameter int unsigned DTCM_BYTES = 256 * 1024,
    parameter int unsigned DEPTH = 2
) (
    input logic clk_i,
    // Assertions use the reset in their disable clause, which the linter counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic step_i,

    // Beats from the AXI slave
    input  logic      beat_valid_i,
    input  dma_beat_t beat_i,
    output logic      beat_ready_o,
    output logic      done_valid_o,
    output dma_done_t done_o,
    output logic      idle_o,

    // Bank side
    output logic     [NUM_BANKS-1:0] dma_req_o,
    output logic     [NUM_BANKS-1:0] cont_req_o,
    output logic     [NUM_BANKS-1:0] reserved_o,
    input  logic     [NUM_BANKS-1:0] start_gnt_i,
    input  logic     [NUM_BANKS-1:0] cont_gnt_i,
    input  cw32_t    [NUM_BANKS-1:0] rdata_i,
    output bank_op_t [NUM_BANKS-1:0] op_o,

    // Word that a read found correctable, for the scrub
    output logic   report_o,
    output waddr_t report_waddr_o
);

  `include "cor_assert.svh"

  localparam int unsigned WORD_SEL_W = $clog2(BEAT_WORDS);

  `COR_STATIC_ASSERT(gen_lanes_check, BEAT_WORDS == NUM_BANKS / 2,
                     "a beat must cover half of the banks")

  typedef enum logic [1:0] {
    LANE_IDLE,
    LANE_MERGE,
    LANE_WRITE
  } lane_state_e;

  dma_beat_t head;
  logic head_valid;
  logic head_pop;
  logic head_bad;
  logic full;

  lane_state_e [BEAT_WORDS-1:0] state_q;
  lane_state_e [BEAT_WORDS-1:0] state_d;
  logic [BEAT_WORDS-1:0] done_q;
  logic [BEAT_WORDS-1:0] done_d;
  logic [BEAT_WORDS-1:0] done_now;
  logic [BEAT_WORDS-1:0] pending;
  logic [BEAT_WORDS-1:0] start;
  logic [BEAT_WORDS-1:0] full_word;
  logic [BEAT_WORDS-1:0] merge_bad;
  logic [BEAT_WORDS-1:0] merge_fail;
  bank_op_t [BEAT_WORDS-1:0] lane_op;
  waddr_t [BEAT_WORDS-1:0] lane_waddr;
  waddr_t [BEAT_WORDS-1:0] fold_waddr;
  bank_t [BEAT_WORDS-1:0] lane_bank;
  cw32_t [BEAT_WORDS-1:0] merged_q;
  cw32_t [BEAT_WORDS-1:0] merged_d;
  logic err_q;
  logic err_d;
  logic all_done;

  // Read return
  logic [BEAT_WORDS-1:0] read_gnt_q;
  logic [BEAT_WORDS-1:0] read_half_q;
  cw32_t [BEAT_WORDS-1:0] read_cw_q;
  cw32_t [BEAT_WORDS-1:0] read_cw;

  // Completion stage
  logic ret_valid_q;
  logic ret_write_q;
  logic ret_err_q;
  logic [BEAT_WORDS-1:0] ret_words_q;
  waddr_t ret_waddr_q;

  // Scrub report
  logic [BEAT_WORDS-1:0] read_corr;
  logic report_q;
  waddr_t report_waddr_q;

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

  // Drop a beat that fails parity, words in a read-modify-write included, and answer it with an
  // error
  assign head_bad = head_valid && dma_beat_parity(head) != head.par;

  // Map the beat's words onto four banks
  for (genvar k = 0; k < BEAT_WORDS; k++) begin : g_lane
    // Only the flags of the checks and the old data are used.
    /* verilator lint_off UNUSEDSIGNAL */
    cor_secded_pkg::secded32_res_t old_res;
    cor_secded_pkg::secded32_res_t new_res;
    /* verilator lint_on UNUSEDSIGNAL */

    assign lane_waddr[k] = waddr_t'({head.addr, WORD_SEL_W'(k)});
    assign fold_waddr[k] = waddr_t'({head.fold_addr, WORD_SEL_W'(k)});
    assign lane_bank[k] = {head.addr[0], WORD_SEL_W'(k)};
    assign full_word[k] = head.wstrb[k] == '1;
    assign pending[k] = head_valid && !head_bad && head.words[k] && !done_q[k]
                        && state_q[k] == LANE_IDLE;
    assign start[k] = pending[k] && start_gnt_i[lane_bank[k]];
    assign merge_fail[k] = state_q[k] == LANE_MERGE && step_i && merge_bad[k];

    // Merge the new bytes over the corrected old word
    assign old_res = cor_secded_pkg::dtcm_check(rdata_i[lane_bank[k]], fold_waddr[k]);
    assign new_res = cor_secded_pkg::dtcm_check(head.wdata[k], fold_waddr[k]);
    assign merge_bad[k] = old_res.fatal || new_res.fatal;
    assign merged_d[k] = cor_secded_pkg::dtcm_encode(
        merge_bytes(old_res.data, new_res.data, head.wstrb[k]), fold_waddr[k]
    );

    always_comb begin
      state_d[k]  = state_q[k];
      done_now[k] = 1'b0;
      unique case (state_q[k])
        LANE_IDLE: begin
          if (start[k]) begin
            if (head.write && !full_word[k]) begin
              state_d[k] = LANE_MERGE;
            end else begin
              done_now[k] = 1'b1;
            end
          end
        end
        LANE_MERGE: begin
          if (head_bad) begin
            state_d[k] = LANE_IDLE;
          end else if (step_i) begin
            state_d[k]  = merge_fail[k] ? LANE_IDLE : LANE_WRITE;
            done_now[k] = merge_fail[k];
          end
        end
        LANE_WRITE: begin
          if (head_bad) begin
            state_d[k] = LANE_IDLE;
          end else if (cont_gnt_i[lane_bank[k]]) begin
            state_d[k]  = LANE_IDLE;
            done_now[k] = 1'b1;
          end
        end
        default: state_d[k] = LANE_IDLE;
      endcase
    end

    // Bank operation of this lane
    always_comb begin
      lane_op[k] = '0;
      lane_op[k].waddr = lane_waddr[k];
      if (state_q[k] == LANE_WRITE) begin
        lane_op[k].we    = 1'b1;
        lane_op[k].wdata = merged_q[k];
      end else begin
        lane_op[k].we    = head.write && full_word[k];
        lane_op[k].wdata = head.wdata[k];
      end
    end

    `COR_ASSERT(write_granted,
                state_q[k] == LANE_WRITE && step_i && !head_bad |-> cont_gnt_i[lane_bank[k]])
    `COR_ASSERT(lane_keeps_beat, state_q[k] != LANE_IDLE |-> head_valid)
    `COR_ASSERT(merge_before_pop,
                state_q[k] == LANE_MERGE && !merge_fail[k] && !head_bad |-> !head_pop)
  end

  // Drive the half of the banks that the head beat covers
  always_comb begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      dma_req_o[bank]  = 1'b0;
      cont_req_o[bank] = 1'b0;
      reserved_o[bank] = 1'b0;
      op_o[bank]       = '0;
      if (bank / BEAT_WORDS == 32'(head.addr[0])) begin
        dma_req_o[bank]  = pending[bank%BEAT_WORDS];
        cont_req_o[bank] = state_q[bank%BEAT_WORDS] == LANE_WRITE && step_i && !head_bad;
        reserved_o[bank] = state_q[bank%BEAT_WORDS] != LANE_IDLE;
        op_o[bank]       = lane_op[bank%BEAT_WORDS];
      end
    end
  end

  // Retire the head once every word is done
  assign all_done = head_valid && &(done_q | done_now | ~head.words);
  assign head_pop = all_done || head_bad;
  assign done_d   = head_pop ? '0 : (done_q | done_now);
  assign err_d    = head_pop ? 1'b0 : (err_q || |merge_fail);

  // Hold the lane states, the done words and the error three times, because a flip there
  // writes a stale merge, skips a strobed word or answers a failed merge with OKAY
  cor_tmr_hold #(
      .WIDTH($bits(state_q) + BEAT_WORDS + 1)
  ) u_lanes (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   ({state_d, done_d, err_d}),
      .q_o   ({state_q, done_q, err_q})
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_gnt_q  <= '0;
      ret_valid_q <= 1'b0;
    end else begin
      read_gnt_q  <= head.write ? '0 : start;
      ret_valid_q <= head_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < BEAT_WORDS; k++) begin
      if (state_q[k] == LANE_MERGE && step_i) begin
        merged_q[k] <= merged_d[k];
      end
      if (start[k]) begin
        read_half_q[k] <= head.addr[0];
      end
      read_cw_q[k] <= read_cw[k];
    end
    if (head_pop) begin
      ret_write_q <= head.write;
      ret_err_q   <= err_q || |merge_fail || head_bad;
      ret_words_q <= head.words;
      ret_waddr_q <= fold_waddr[0];
    end
  end

  // Take each read word in the cycle after its grant
  for (genvar k = 0; k < BEAT_WORDS; k++) begin : g_read
    assign read_cw[k] = read_gnt_q[k] ? rdata_i[{read_half_q[k], WORD_SEL_W'(k)}] : read_cw_q[k];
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
      res = cor_secded_pkg::dtcm_check(read_cw[k], ret_waddr_q + waddr_t'(k));
      if (!ret_write_q && ret_words_q[k]) begin
        done_o.rdata[XLEN*k+:XLEN] = res.data;
        done_o.err = done_o.err || res.fatal;
        read_corr[k] = res.err && !res.fatal;
      end
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Report the lowest corrected word of a read beat, the next read of the others reports them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q <= 1'b0;
    end else begin
      report_q <= ret_valid_q && !ret_write_q && !ret_err_q && |read_corr;
    end
  end

  always_ff @(posedge clk_i) begin
    report_waddr_q <= ret_waddr_q;
    for (int k = BEAT_WORDS - 1; k >= 0; k--) begin
      if (read_corr[k]) begin
        report_waddr_q <= ret_waddr_q + waddr_t'(k);
      end
    end
  end

  assign report_o       = report_q;
  assign report_waddr_o = report_waddr_q;

  `COR_ASSERT(start_needs_step, |start |-> step_i)
  `COR_ASSERT(head_address_in_range, head_valid |-> 32'(head.addr) < DTCM_BYTES / AXI_STRB_W)
  `COR_ASSERT_KNOWN(done_known, done_valid_o)

endmodule
