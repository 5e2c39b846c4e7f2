// Fetch-flag parity upsets in D

module tb_flag_upset
  import cor_pkg::*;
  import cor_fe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni
);

  import "DPI-C" function void cor_tb_flag_upset(input int bundle_pc);

  // A program marks a bundle with this word in slot 0 (lui x31, 0x7ec02)
  localparam word_t MARK = 32'h7ec0_2fb7;

  bit enabled;
  bit armed;
  bit forcing;
  bit flipped;
  fe_bundle_t d_bundle;
  logic d_flag_bad;

  initial enabled = $test$plusargs("flag_upset=1");

  assign d_bundle = cor_front.u_decode.d_q;
  assign d_flag_bad = ^{d_bundle.is_nop, d_bundle.uclass, d_bundle.fetch_fault, d_bundle.flag_parity};

  // Invert the flag parity of the marked bundle on its way into D until its first group issues
  // with it. The force sits on the net between fetch and decode, so the D register and the skid
  // entry take the bad parity only for the marked bundle. A bundle that D drops before it
  // issues, behind a redirect, arrives with the bad parity again, and its refetch after the
  // replay arrives clean.
  always @(negedge clk_i) begin
    if (!rst_ni || !enabled) begin
      if (forcing) release cor_front.fe_bundle.flag_parity;
      forcing = 1'b0;
      armed = enabled;
    end else begin
      if (armed && cor_front.u_decode.issue && !cor_front.u_decode.second
          && d_bundle.cw[0][XLEN-1:0] == MARK && d_flag_bad) begin
        cor_tb_flag_upset(d_bundle.pc);
        $display("flag_upset: bundle %08x issues with its flag parity inverted at %0t", d_bundle.pc,
                 $time);
        armed = 1'b0;
      end
      if (forcing && (!armed || cor_front.fe_bundle.cw[0][XLEN-1:0] != MARK)) begin
        release cor_front.fe_bundle.flag_parity;
        forcing = 1'b0;
      end
      if (armed && !forcing && cor_front.fe_valid && cor_front.fe_bundle.cw[0][XLEN-1:0] == MARK)
      begin
        flipped = !cor_front.fe_bundle.flag_parity;
        force cor_front.fe_bundle.flag_parity = flipped;
        forcing = 1'b1;
      end
    end
  end

endmodule

bind cor_front tb_flag_upset u_flag_upset (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);
