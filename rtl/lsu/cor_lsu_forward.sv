// Store-buffer forwarding for one load

module cor_lsu_forward
  import cor_pkg::*;
  import cor_lsu_pkg::*;
#(
    parameter  int unsigned ENTRIES = 16,
    localparam int unsigned IDX_W   = $clog2(ENTRIES)
) (
    input  sb_view_t [ENTRIES-1:0] view_i,
    input  logic     [  IDX_W-1:0] tail_i,
    input  logic                   valid_i,
    input  waddr_t                 waddr_i,
    input  strb_t                  strb_i,
    output logic                   hit_o,
    output logic                   partial_o,
    output logic     [  IDX_W-1:0] idx_o,
    output cw32_t                  data_cw_o
);

  logic [ENTRIES-1:0] match;
  logic [ENTRIES-1:0] match_young;
  logic [ENTRIES-1:0] pick;
  logic found_young;
  logic found_any;
  logic [IDX_W-1:0] idx_young;
  logic [IDX_W-1:0] idx_any;

  // Match entries that share a byte with the load
  for (genvar i = 0; i < ENTRIES; i++) begin : gen_match
    assign match[i] = valid_i && view_i[i].valid && view_i[i].waddr == waddr_i
                   && |(view_i[i].strb & strb_i);
  end

  assign match_young = match & ((ENTRIES'(1) << tail_i) - ENTRIES'(1));

  // Take the youngest match, entries below the tail are the younger ones
  always_comb begin
    found_young = 1'b0;
    found_any   = 1'b0;
    idx_young   = '0;
    idx_any     = '0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      if (match_young[i]) begin
        found_young = 1'b1;
        idx_young   = IDX_W'(i);
      end
      if (match[i]) begin
        found_any = 1'b1;
        idx_any   = IDX_W'(i);
      end
    end
  end

  assign hit_o = found_any;
  assign idx_o = found_young ? idx_young : idx_any;

  // Select the entry and check that it covers every byte
  for (genvar i = 0; i < ENTRIES; i++) begin : gen_pick
    assign pick[i] = IDX_W'(i) == idx_o;
  end

  always_comb begin
    data_cw_o = '0;
    partial_o = 1'b0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      if (pick[i]) begin
        data_cw_o = view_i[i].data_cw;
        partial_o = found_any && (strb_i & ~view_i[i].strb) != '0;
      end
    end
  end

endmodule
