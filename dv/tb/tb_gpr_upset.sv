// Correctable upset of one GPR

module tb_gpr_upset (
    input logic clk_i,
    input logic rst_ni
);

  // A program arms the upset by writing this value to x7
  localparam int unsigned ENTRY = 7;
  localparam int unsigned FLIP_BIT = 9;
  localparam logic [31:0] MARK = 32'h5afe_0001;

  bit enabled;
  bit armed;
  bit forcing;

  initial enabled = $test$plusargs("gpr_upset=1");

  // Flip one stored bit once per write of the value, holding the force over one clock edge
  always @(negedge clk_i) begin
    if (!rst_ni || !enabled) begin
      armed = 1'b1;
      forcing = 1'b0;
    end else if (forcing) begin
      release cor_regfile.regs_q[ENTRY][FLIP_BIT];
      forcing = 1'b0;
    end else if (cor_regfile.regs_q[ENTRY][31:0] == MARK && armed) begin
      force cor_regfile.regs_q[ENTRY][FLIP_BIT] = ~MARK[FLIP_BIT];
      $display("gpr_upset: bit %0d of x7 flipped at %0t", FLIP_BIT, $time);
      armed = 1'b0;
      forcing = 1'b1;
    end else if (cor_regfile.regs_q[ENTRY][31:0] != MARK && cor_regfile.regs_q[ENTRY][31:0] != (MARK ^ (32'(1) << FLIP_BIT))) begin
      armed = 1'b1;
    end
  end

endmodule

bind cor_regfile tb_gpr_upset u_gpr_upset (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);
