// Correctable upset of one accumulator

module tb_acc_upset (
    input logic clk_i,
    input logic rst_ni
);

  // A program arms the upset by writing this value to acc1
  localparam int unsigned ENTRY = 1;
  localparam int unsigned FLIP_BIT = 40;
  localparam logic [63:0] MARK = 64'h5afe_0002_5afe_0002;

  bit enabled;
  bit armed;
  bit forcing;

  initial enabled = $test$plusargs("acc_upset=1");

  // Flip one stored bit once per write of the value, holding the force over one clock edge
  always @(negedge clk_i) begin
    if (!rst_ni || !enabled) begin
      armed = 1'b1;
      forcing = 1'b0;
    end else if (forcing) begin
      release cor_accfile.accs_q[ENTRY][FLIP_BIT];
      forcing = 1'b0;
    end else if (cor_accfile.accs_q[ENTRY][63:0] == MARK && armed) begin
      force cor_accfile.accs_q[ENTRY][FLIP_BIT] = ~MARK[FLIP_BIT];
      $display("acc_upset: bit %0d of acc1 flipped at %0t", FLIP_BIT, $time);
      armed = 1'b0;
      forcing = 1'b1;
    end else if (cor_accfile.accs_q[ENTRY][63:0] != MARK && cor_accfile.accs_q[ENTRY][63:0] != (MARK ^ (64'(1) << FLIP_BIT))) begin
      armed = 1'b1;
    end
  end

endmodule

bind cor_accfile tb_acc_upset u_acc_upset (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);
