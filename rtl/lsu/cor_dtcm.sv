// Data TCM banks

module cor_dtcm
  import cor_pkg::*;
  import cor_lsu_pkg::*;
#(
    parameter int unsigned DTCM_BYTES = 256 * 1024
) (
    input  logic                   clk_i,
    // Assertions use the reset in their disable clause, which the linter counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                   tcm_init_i,
    output logic                   init_busy_o,
    input  logic                   block_i,
    input  logic   [NUM_BANKS-1:0] req_i,
    input  logic   [NUM_BANKS-1:0] we_i,
    input  waddr_t [NUM_BANKS-1:0] waddr_i,
    input  cw32_t  [NUM_BANKS-1:0] wdata_i,
    output cw32_t  [NUM_BANKS-1:0] rdata_o
);

  `include "cor_assert.svh"

  localparam int unsigned WORDS = DTCM_BYTES / BYTES;
  localparam int unsigned WADDR_W = $clog2(WORDS);
  localparam int unsigned BANK_WORDS = WORDS / NUM_BANKS;
  localparam int unsigned ROW_W = WADDR_W - BANK_W;

  typedef enum logic [1:0] {
    INIT_START,
    INIT_RUN,
    INIT_DONE
  } init_state_e;

  init_state_e init_state_q;
  init_state_e init_state_d;
  logic [ROW_W-1:0] init_row_q;
  logic [ROW_W-1:0] init_row_d;
  logic init_run;

  `COR_STATIC_ASSERT(gen_size_check, WADDR_W <= MAX_WADDR_W && WADDR_W > BANK_W,
                     "DTCM size out of range")

  // Sample the zeroing strap in the first cycle after reset
  always_comb begin
    init_state_d = init_state_q;
    init_row_d   = init_row_q;
    unique case (init_state_q)
      INIT_START: init_state_d = tcm_init_i ? INIT_RUN : INIT_DONE;
      INIT_RUN: begin
        init_row_d = init_row_q + 1'b1;
        if (init_row_q == ROW_W'(BANK_WORDS - 1)) begin
          init_state_d = INIT_DONE;
        end
      end
      default: init_state_d = INIT_DONE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_state_q <= INIT_START;
      init_row_q   <= '0;
    end else begin
      init_state_q <= init_state_d;
      init_row_q   <= init_row_d;
    end
  end

  assign init_run    = init_state_q == INIT_RUN;
  assign init_busy_o = init_state_q != INIT_DONE;

  // Banks, zero codewords carry the folded address during init
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank
    logic ram_req;
    logic ram_we;
    logic [ROW_W-1:0] ram_row;
    cw32_t ram_wdata;
    waddr_t init_waddr;

    assign init_waddr = waddr_t'({init_row_q, BANK_W'(bank)});
    assign ram_req    = (init_run || req_i[bank]) && !block_i;
    assign ram_we     = init_run || we_i[bank];
    assign ram_row    = init_run ? init_row_q : waddr_i[bank][WADDR_W-1:BANK_W];
    assign ram_wdata  = init_run ? cor_secded_pkg::dtcm_encode('0, init_waddr) : wdata_i[bank];

    cor_ram_sp #(
        .DEPTH (BANK_WORDS),
        .WIDTH (CW32_W),
        .TAG   ("dtcm"),
        .COLUMN(bank)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req),
        .we_i   (ram_we),
        .addr_i (ram_row),
        .wdata_i(ram_wdata),
        .rdata_o(rdata_o[bank])
    );

    `COR_ASSERT(no_enable_before_reset, block_i |-> !ram_req)
    `COR_ASSERT(no_access_in_init, !(init_busy_o && req_i[bank]))
    `COR_ASSERT(bank_matches, req_i[bank] |-> waddr_i[bank][BANK_W-1:0] == BANK_W'(bank))
  end

endmodule
