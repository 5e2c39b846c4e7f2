// Upsets of one stored GPR

module tb_gpr_upset (
    input logic clk_i,
    input logic rst_ni
);

  // A program arms the upset by writing the mark of its kind to x7
  localparam int unsigned ENTRY = 7;
  localparam int unsigned FLIP_BIT = 9;
  localparam int unsigned KIND_NONE = 0;
  localparam int unsigned KIND_SINGLE = 1;
  localparam int unsigned KIND_DOUBLE = 2;
  localparam logic [31:0] SINGLE_MARK = 32'h5afe_0001;
  localparam logic [31:0] DOUBLE_MARK = 32'h5afe_0003;

  int unsigned kind;
  logic [31:0] mark;
  logic [31:0] flips;
  bit armed;
  bit forcing;

  // The double upset flips a second bit beside the first, which SECDED cannot correct
  initial begin
    if (!$value$plusargs("gpr_upset=%d", kind)) kind = KIND_NONE;
    mark  = kind == KIND_DOUBLE ? DOUBLE_MARK : SINGLE_MARK;
    void'($value$plusargs("gpr_upset_mark=%h", mark));
    flips = kind == KIND_DOUBLE ? 32'b11 << FLIP_BIT : 32'b1 << FLIP_BIT;
  end

  // Flip the stored bits once per write of the mark, holding the force over one clock edge
  always @(negedge clk_i) begin
    if (!rst_ni || kind == KIND_NONE) begin
      armed = 1'b1;
      forcing = 1'b0;
    end else if (forcing) begin
      release cor_regfile.regs_q[ENTRY][31:0];
      forcing = 1'b0;
    end else if (cor_regfile.regs_q[ENTRY][31:0] == mark && armed) begin
      force cor_regfile.regs_q[ENTRY][31:0] = mark ^ flips;
      $display("gpr_upset: bits %b of x7 flipped at %0t", flips, $time);
      armed = 1'b0;
      forcing = 1'b1;
    end else if (cor_regfile.regs_q[ENTRY][31:0] != mark && cor_regfile.regs_q[ENTRY][31:0] != (mark ^ flips)) begin
      armed = 1'b1;
    end
  end

endmodule

bind cor_regfile tb_gpr_upset u_gpr_upset (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);
