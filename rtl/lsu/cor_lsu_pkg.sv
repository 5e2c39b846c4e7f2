// Load-store unit types

package cor_lsu_pkg;

  import cor_pkg::*;

  localparam int unsigned NUM_BANKS = 8;
  localparam int unsigned BANK_W = 3;
  localparam int unsigned BYTES = 4;

  // Word address in the DTCM, sized for the largest TCM
  localparam int unsigned MAX_WADDR_W = 17;
  typedef logic [MAX_WADDR_W-1:0] waddr_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [BYTES-1:0] strb_t;

  // Drain, scrub and DMA requests to one bank
  typedef enum logic [2:0] {
    CLS_CONT,
    CLS_AWAIT,
    CLS_SCRUB,
    CLS_DRAIN,
    CLS_DMA
  } req_class_e;

  // Bank access from a sequencer
  typedef struct packed {
    logic   we;
    waddr_t waddr;
    cw32_t  wdata;
  } bank_op_t;

  // Store-buffer entry as the forwarding logic sees it
  typedef struct packed {
    logic   valid;
    waddr_t waddr;
    strb_t  strb;
    cw32_t  data_cw;
  } sb_view_t;

  // Kind of a store-buffer entry, held in three copies
  typedef struct packed {
    logic      device;
    logic      machine;
    mem_size_e size;
  } sb_kind_t;

  // Address and strobes packed into one protected word
  localparam int unsigned META_PAD = XLEN - MAX_WADDR_W - BYTES;

  function automatic word_t meta_word(strb_t strb, waddr_t waddr);
    return {{META_PAD{1'b0}}, strb, waddr};
  endfunction

  // Byte merge under a strobe
  function automatic word_t merge_bytes(word_t base, word_t over, strb_t strb);
    word_t result;
    for (int i = 0; i < BYTES; i++) begin
      result[8*i+:8] = strb[i] ? over[8*i+:8] : base[8*i+:8];
    end
    return result;
  endfunction

  // Two flipped check bits make an uncorrectable word on purpose
  localparam cw32_t POISON = cw32_t'(3) << XLEN;

endpackage
