// Branch target buffer

module cor_btb
  import cor_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8,
    parameter int unsigned ENTRIES   = 64
) (
    input logic clk_i,
    input logic rst_ni,

    input  word_t lookup_pc_i,
    output logic  hit_o,
    output word_t target_o,

    input logic  upd_valid_i,
    input word_t upd_pc_i,
    input logic  upd_taken_i,
    input word_t upd_target_i
);

  `include "cor_assert.svh"

  localparam int unsigned BUNDLE_SHIFT = $clog2(4 * NUM_SLOTS);
  localparam int unsigned INDEX_W = $clog2(ENTRIES);
  localparam int unsigned TAG_LSB = BUNDLE_SHIFT + INDEX_W;
  localparam int unsigned TAG_W = XLEN - TAG_LSB;
  localparam int unsigned TARGET_W = XLEN - 2;

  `COR_STATIC_ASSERT(gen_entries_check, (ENTRIES & (ENTRIES - 1)) == 0,
                     "BTB entries must be a power of two")

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [TARGET_W-1:0] target_t;

  // Ignore the offset within a bundle
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_offsets;
  assign unused_offsets = ^{lookup_pc_i[BUNDLE_SHIFT-1:0], upd_pc_i[BUNDLE_SHIFT-1:0],
                            upd_target_i[1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  logic    [ENTRIES-1:0] valid_q;
  tag_t                  tag_q        [ENTRIES];
  target_t               target_q     [ENTRIES];

  index_t                lookup_index;
  index_t                upd_index;
  tag_t                  upd_tag;
  logic                  upd_alloc;
  logic                  upd_clear;

  // Look up the fetch PC
  assign lookup_index = lookup_pc_i[TAG_LSB-1:BUNDLE_SHIFT];
  assign hit_o = valid_q[lookup_index] && tag_q[lookup_index] == lookup_pc_i[XLEN-1:TAG_LSB];
  assign target_o = {target_q[lookup_index], 2'b00};

  // Allocate taken branches in the ITCM and in cached code, drop an entry whose branch fell
  // through. The tag is the whole bundle PC, so no two regions alias.
  assign upd_index = upd_pc_i[TAG_LSB-1:BUNDLE_SHIFT];
  assign upd_tag = upd_pc_i[XLEN-1:TAG_LSB];
  assign upd_alloc = upd_valid_i && upd_taken_i;
  assign upd_clear = upd_valid_i && !upd_alloc && valid_q[upd_index] && tag_q[upd_index] == upd_tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (upd_alloc) begin
      valid_q[upd_index] <= 1'b1;
    end else if (upd_clear) begin
      valid_q[upd_index] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (upd_alloc) begin
      tag_q[upd_index]    <= upd_tag;
      target_q[upd_index] <= upd_target_i[XLEN-1:2];
    end
  end

  `COR_ASSERT(update_known, !$isunknown(upd_valid_i))

endmodule
