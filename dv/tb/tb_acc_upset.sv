// Upsets of one stored accumulator

module tb_acc_upset (
    input logic clk_i,
    input logic rst_ni
);

  // A program arms the upset by writing the mark of its kind to acc1
  localparam int unsigned ENTRY = 1;
  localparam int unsigned FLIP_BIT = 40;
  localparam int unsigned KIND_NONE = 0;
  localparam int unsigned KIND_SINGLE = 1;
  localparam int unsigned KIND_DOUBLE = 2;
  localparam logic [63:0] SINGLE_MARK = 64'h5afe_0002_5afe_0002;
  localparam logic [63:0] DOUBLE_MARK = 64'h5afe_0004_5afe_0004;

  int unsigned kind;
  logic [63:0] mark;
  logic [63:0] flips;
  bit armed;
  bit forcing;

  // The double upset flips a second bit beside the first, which SECDED cannot correct
  initial begin
    if (!$value$plusargs("acc_upset=%d", kind)) kind = KIND_NONE;
    mark  = kind == KIND_DOUBLE ? DOUBLE_MARK : SINGLE_MARK;
    flips = kind == KIND_DOUBLE ? 64'b11 << FLIP_BIT : 64'b1 << FLIP_BIT;
  end

  // Flip the stored bits once per write of the mark, holding the force over one clock edge
  always @(negedge clk_i) begin
    if (!rst_ni || kind == KIND_NONE) begin
      armed = 1'b1;
      forcing = 1'b0;
    end else if (forcing) begin
      release cor_accfile.accs_q[ENTRY][63:0];
      forcing = 1'b0;
    end else if (cor_accfile.accs_q[ENTRY][63:0] == mark && armed) begin
      force cor_accfile.accs_q[ENTRY][63:0] = mark ^ flips;
      $display("acc_upset: bits %h of acc1 flipped at %0t", flips, $time);
      armed = 1'b0;
      forcing = 1'b1;
    end else if (cor_accfile.accs_q[ENTRY][63:0] != mark && cor_accfile.accs_q[ENTRY][63:0] != (mark ^ flips)) begin
      armed = 1'b1;
    end
  end

endmodule

bind cor_accfile tb_acc_upset u_acc_upset (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);
