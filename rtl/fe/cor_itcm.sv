// Instruction TCM

module cor_itcm
  import cor_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8,
    parameter int unsigned ITCM_BYTES = 128 * 1024,
    localparam int unsigned ROWS = ITCM_BYTES / (4 * NUM_SLOTS),
    localparam int unsigned ROW_W = $clog2(ROWS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Zeroing after reset
    input  logic tcm_init_i,
    output logic init_busy_o,
    input  logic block_i,

    // Bundle read for fetch
    output logic                  fetch_ready_o,
    input  logic                  fetch_req_i,
    input  logic  [    ROW_W-1:0] fetch_row_i,
    output cw32_t [NUM_SLOTS-1:0] rdata_o,

    // Correction of one word
    input logic  fix_valid_i,
    input word_t fix_addr_i,

    // DMA access of one row
    input  logic                  dma_hold_i,
    input  logic                  dma_req_i,
    input  logic                  dma_we_i,
    input  logic                  dma_lock_i,
    input  logic  [    ROW_W-1:0] dma_row_i,
    input  logic  [NUM_SLOTS-1:0] dma_columns_i,
    input  cw32_t [NUM_SLOTS-1:0] dma_wdata_i,
    output logic                  dma_gnt_o
);

  `include "cor_assert.svh"

  localparam int unsigned ITCM_ADDR_W = $clog2(ITCM_BYTES);
  localparam int unsigned COLUMN_W = $clog2(NUM_SLOTS);
  localparam int unsigned BUNDLE_SHIFT = COLUMN_W + 2;
  localparam int unsigned DMA_AGE_LIMIT = 16;
  localparam int unsigned AGE_W = $clog2(DMA_AGE_LIMIT + 1);

  `COR_STATIC_ASSERT(gen_size_check, (ITCM_BYTES & (ITCM_BYTES - 1)) == 0 && ROWS >= 2,
                     "ITCM_BYTES must be a power of two of at least two bundles")

  typedef logic [ROW_W-1:0] row_t;
  typedef logic [COLUMN_W-1:0] column_t;

  typedef enum logic [1:0] {
    INIT_START,
    INIT_CLEAR,
    INIT_DONE
  } init_state_e;

  init_state_e [          2:0] init_state_q;
  init_state_e                 init_state;
  init_state_e                 init_state_d;
  row_t                        init_row_q;
  logic                        init_clear;

  logic                        fix_accept;
  logic                        fix_start;
  logic                        fix_pending_q;
  row_t                        fix_pending_row_q;
  column_t                     fix_pending_column_q;
  logic        [          1:0] fix_check_q;
  logic                        fix_checking;
  row_t                        fix_row_q;
  column_t                     fix_column_q;
  logic                        fix_parity_q;
  cw32_t                       fix_word;
  cw32_t                       fix_flip;
  logic                        fix_write;

  logic        [NUM_SLOTS-1:0] ram_req;
  logic                        ram_we;
  row_t                        ram_addr;
  cw32_t       [NUM_SLOTS-1:0] ram_wdata;

  logic        [    AGE_W-1:0] dma_age_q;
  logic                        dma_ok;
  logic                        dma_first;

  // Sample the strap once, then clear one row per cycle
  // The state is held in three copies because one flip into clearing would wipe the ITCM.
  assign init_state = init_state_e'((init_state_q[0] & init_state_q[1])
                                    | (init_state_q[0] & init_state_q[2])
                                    | (init_state_q[1] & init_state_q[2]));
  assign init_clear = init_state == INIT_CLEAR;

  always_comb begin
    init_state_d = init_state;
    unique case (init_state)
      INIT_START: init_state_d = tcm_init_i ? INIT_CLEAR : INIT_DONE;
      INIT_CLEAR: init_state_d = (init_row_q == row_t'(ROWS - 1)) ? INIT_DONE : INIT_CLEAR;
      default: init_state_d = INIT_DONE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_state_q <= {3{INIT_START}};
      init_row_q   <= '0;
    end else begin
      init_state_q <= {3{init_state_d}};
      if (init_clear) begin
        init_row_q <= init_row_q + row_t'(1);
      end
    end
  end

  assign init_busy_o = init_state != INIT_DONE;

  // Ignore the byte offset of a correction address
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] unused_fix_offset;
  assign unused_fix_offset = fix_addr_i[1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // Hold one correction request while another runs
  assign fix_checking = |fix_check_q;
  assign fix_start = fix_pending_q && !init_busy_o && !fix_checking && !dma_lock_i;
  assign fix_accept = fix_valid_i && (!fix_pending_q || fix_start)
                      && fix_addr_i[XLEN-1:ITCM_ADDR_W] == ITCM_BASE[XLEN-1:ITCM_ADDR_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fix_pending_q <= 1'b0;
      fix_check_q   <= '0;
    end else begin
      fix_pending_q <= fix_accept || (fix_pending_q && !fix_start);
      fix_check_q   <= {2{fix_start}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (fix_accept) begin
      fix_pending_row_q    <= fix_addr_i[ITCM_ADDR_W-1:BUNDLE_SHIFT];
      fix_pending_column_q <= fix_addr_i[BUNDLE_SHIFT-1:2];
    end
    if (fix_start) begin
      fix_row_q    <= fix_pending_row_q;
      fix_column_q <= fix_pending_column_q;
      fix_parity_q <= ^{fix_pending_row_q, fix_pending_column_q};
    end
  end

  // Write back only if the fresh read is still correctable
  // Flipping the one bit the syndrome names keeps the encoder off this path. The write also needs
  // both check flags and a clean address parity, so one flip never writes a word to another row.
  assign fix_word = rdata_o[fix_column_q];
  assign fix_flip = cor_secded_pkg::secded39_flip(cor_secded_pkg::secded39_syndrome(fix_word));
  assign fix_write = &fix_check_q && |fix_flip && fix_parity_q == ^{fix_row_q, fix_column_q};

  // Let DMA go ahead of fetch once it has waited long enough, never in a replay window. The
  // second access of a read-modify-write always goes first, so the pair stays atomic.
  assign dma_ok = dma_req_i && (dma_lock_i || !dma_hold_i);
  assign dma_first = dma_ok && (dma_lock_i || dma_age_q == AGE_W'(DMA_AGE_LIMIT));
  assign dma_gnt_o = dma_ok && !init_busy_o && !fix_start && !fix_checking
                     && (dma_first || !fetch_req_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dma_age_q <= '0;
    end else if (!dma_req_i || dma_gnt_o) begin
      dma_age_q <= '0;
    end else if (dma_age_q != AGE_W'(DMA_AGE_LIMIT)) begin
      dma_age_q <= dma_age_q + 1'b1;
    end
  end

  // Share one port between zeroing, correction, DMA and fetch
  assign fetch_ready_o = !init_busy_o && !fix_pending_q && !fix_checking && !dma_first;

  always_comb begin
    ram_req   = '0;
    ram_we    = 1'b0;
    ram_addr  = fetch_row_i;
    ram_wdata = '0;
    if (init_clear) begin
      ram_req  = '1;
      ram_we   = 1'b1;
      ram_addr = init_row_q;
    end else if (fix_start) begin
      ram_req[fix_pending_column_q] = 1'b1;
      ram_addr = fix_pending_row_q;
    end else if (fix_checking) begin
      ram_req[fix_column_q] = fix_write;
      ram_we    = 1'b1;
      ram_addr  = fix_row_q;
      ram_wdata = {NUM_SLOTS{fix_word ^ fix_flip}};
    end else if (dma_gnt_o) begin
      ram_req   = dma_columns_i;
      ram_we    = dma_we_i;
      ram_addr  = dma_row_i;
      ram_wdata = dma_wdata_i;
    end else if (fetch_req_i) begin
      ram_req = '1;
    end
    if (block_i) begin
      ram_req = '0;
    end
  end

  // Word columns
  for (genvar column = 0; column < NUM_SLOTS; column++) begin : gen_column
    cor_ram_sp #(
        .DEPTH (ROWS),
        .WIDTH (CW32_W),
        .TAG   ("itcm"),
        .COLUMN(column)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req[column]),
        .we_i   (ram_we),
        .addr_i (ram_addr),
        .wdata_i(ram_wdata[column]),
        .rdata_o(rdata_o[column])
    );
  end

  `COR_ASSERT(no_enable_before_reset, block_i |-> ram_req == '0)
  `COR_ASSERT(fetch_only_when_ready, fetch_req_i |-> fetch_ready_o)
  `COR_ASSERT(init_excludes_fix, init_busy_o |-> !fix_checking)
  `COR_ASSERT(fix_check_follows_start, fix_checking |-> $past(fix_start))
  `COR_ASSERT(fix_one_column, fix_checking |-> $onehot0(ram_req))
  `COR_ASSERT(dma_not_with_fetch, dma_gnt_o |-> !(fetch_req_i && fetch_ready_o))
  `COR_ASSERT(dma_lock_no_fix, dma_lock_i |-> !fix_checking)
  `COR_ASSERT_KNOWN(init_state_known, init_state)

endmodule
