// Bus interface types

// Some codes are named for the reader and never compared against.
/* verilator lint_off UNUSEDPARAM */
package cor_bus_pkg;

  import cor_pkg::*;

  // AXI widths and codes
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_SIZE_MAX = 4;

  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] BURST_WRAP = 2'b10;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // One AXI beat is four TCM words
  localparam int unsigned BEAT_WORDS = AXI_DATA_W / XLEN;
  localparam int unsigned BEAT_SHIFT = $clog2(AXI_STRB_W);
  localparam int unsigned BEAT_ADDR_W = TCM_APERTURE_BITS - BEAT_SHIFT;

  typedef logic [BEAT_ADDR_W-1:0] beat_addr_t;

  // DMA targets
  localparam int unsigned NUM_DMA_TCMS = 2;
  localparam int unsigned DMA_ITCM = 0;
  localparam int unsigned DMA_DTCM = 1;

  // Beat handed to a TCM. Write words travel as (39,32) codewords from the AXI input on, with
  // the DTCM address already folded in. The DTCM takes that fold from fold_addr and the bank
  // address from addr, and par covers every field but the codewords.
  typedef struct packed {
    logic write;
    beat_addr_t addr;
    beat_addr_t fold_addr;
    logic [BEAT_WORDS-1:0] words;
    cw32_t [BEAT_WORDS-1:0] wdata;
    logic [BEAT_WORDS-1:0][3:0] wstrb;
    logic par;
  } dma_beat_t;

  // Completion of a beat, in the order the beats were taken
  typedef struct packed {
    logic write;
    logic err;
    logic [AXI_DATA_W-1:0] rdata;
  } dma_done_t;

  // Device accesses from the load-store unit to the AXI master, one load and one store at a time
  typedef struct packed {
    logic ld_valid;
    word_t ld_addr;
    mem_size_e ld_size;
    logic ld_machine;
    logic st_valid;
    word_t st_addr;
    word_t st_data;
    mem_size_e st_size;
    logic st_machine;
  } dev_req_t;

  typedef struct packed {
    logic  ld_ready;
    logic  ld_done;
    cw32_t ld_data;
    logic  ld_err;
    logic  st_ready;
    logic  st_done;
    logic  st_err;
  } dev_rsp_t;

  // Merge the strobed bytes of a new word over an old one
  function automatic word_t merge_strobed(word_t old_word, word_t new_word, logic [3:0] strb);
    word_t merged;
    for (int unsigned i = 0; i < 4; i++) begin
      merged[8*i+:8] = strb[i] ? new_word[8*i+:8] : old_word[8*i+:8];
    end
    return merged;
  endfunction

  // Even parity of a beat without its codewords
  // The codewords and the stored parity bit are left out on purpose.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic dma_beat_parity(dma_beat_t beat);
    return ^{beat.write, beat.addr, beat.fold_addr, beat.words, beat.wstrb};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Severity order of two AXI responses
  function automatic logic [1:0] resp_worse(logic [1:0] a, logic [1:0] b);
    if (a == RESP_DECERR || b == RESP_DECERR) begin
      return RESP_DECERR;
    end
    if (a == RESP_SLVERR || b == RESP_SLVERR) begin
      return RESP_SLVERR;
    end
    return RESP_OKAY;
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
