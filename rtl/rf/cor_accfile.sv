// Accumulator file

module cor_accfile
  import cor_pkg::*;
  import cor_secded_pkg::*;
#(
    parameter int unsigned NUM_RD = 4,
    parameter int unsigned NUM_WR = 4
) (
    input  logic                 clk_i,
    // Assertions use the reset in their disable clause, which the linter counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  acc_t    [NUM_RD-1:0] raddr_i,
    output dword_t  [NUM_RD-1:0] rdata_o,
    output logic    [NUM_RD-1:0] rerr_o,
    output logic    [NUM_RD-1:0] rfatal_o,
    input  logic    [NUM_RD-1:0] rtaken_i,
    input  acc_wr_t [NUM_WR-1:0] wr_i,
    output logic                 scrub_busy_o,
    output logic                 fix_o
);

  `include "cor_assert.svh"

  cw64_t [NUM_ACCS-1:0]               accs_q;
  cw64_t [NUM_ACCS-1:0]               accs_d;
  logic  [NUM_ACCS-1:0]               entry_armed;
  logic                               commit_any;
  logic  [NUM_ACCS-1:0]               commit_we;
  cw64_t [NUM_ACCS-1:0]               kept;
  cw64_t [NUM_ACCS-1:0]               commit_wdata;
  logic  [NUM_ACCS-1:0]               pending_q;
  logic  [NUM_ACCS-1:0]               pending_d;
  logic  [NUM_ACCS-1:0]               read_mark;
  logic  [  NUM_RD-1:0][NUM_ACCS-1:0] port_mark;
  logic  [NUM_ACCS-1:0]               scrub_sel;
  logic  [NUM_ACCS-1:0]               scrub_we;
  cw64_t [NUM_ACCS-1:0]               entry_flip;
  logic  [NUM_ACCS-1:0]               entry_fix;
  cw64_t [  NUM_WR-1:0]               port_wdata;

  // Read raw data and flag errors in parallel
  for (genvar port = 0; port < NUM_RD; port++) begin : gen_read
    cw64_t  cw;
    chk64_t syndrome;
    logic   fixable;

    assign cw             = accs_q[raddr_i[port]];
    assign syndrome       = secded72_syndrome(cw);
    assign fixable        = |secded72_flip(syndrome);

    assign rdata_o[port]  = cw[63:0];
    assign rerr_o[port]   = fixable;
    assign rfatal_o[port] = (syndrome != '0) && !fixable;

    // Mark the entry for a scrub once its flagged operand enters EX1
    always_comb begin
      port_mark[port] = '0;
      port_mark[port][raddr_i[port]] = fixable && rtaken_i[port];
    end
  end

  // Collect the marks of every port
  always_comb begin
    read_mark = '0;
    for (int unsigned port = 0; port < NUM_RD; port++) begin
      read_mark |= port_mark[port];
    end
  end

  // Correct each write codeword, so a flip in the WB register reaches storage clean
  for (genvar port = 0; port < NUM_WR; port++) begin : gen_write_fix
    assign port_wdata[port] = wr_i[port].data ^ secded72_flip(secded72_syndrome(wr_i[port].data));
  end

  // Pick each entry's write from the armed ports, the higher port wins
  // As in the register file, only the strobe waits for the commit decision.
  always_comb begin
    entry_armed  = '0;
    commit_wdata = '0;
    for (int unsigned port = 0; port < NUM_WR; port++) begin
      if (wr_i[port].armed) begin
        entry_armed[wr_i[port].addr]  = 1'b1;
        commit_wdata[wr_i[port].addr] = port_wdata[port];
      end
    end
  end

  // Strobe the armed entries on commit
  always_comb begin
    commit_any = 1'b0;
    for (int unsigned port = 0; port < NUM_WR; port++) begin
      commit_any |= wr_i[port].en;
    end
  end

  assign commit_we = entry_armed & {NUM_ACCS{commit_any}};

  // Pick the lowest pending entry
  always_comb begin
    scrub_sel = '0;
    for (int entry = NUM_ACCS - 1; entry >= 0; entry--) begin
      if (pending_q[entry]) begin
        scrub_sel = '0;
        scrub_sel[entry] = 1'b1;
      end
    end
  end

  // Check every entry beside the pick
  // A syndrome per entry keeps the pick out of the codeword path, so that the pending set only
  // gates the write enables.
  for (genvar entry = 0; entry < NUM_ACCS; entry++) begin : gen_scrub_check
    assign entry_flip[entry] = secded72_flip(secded72_syndrome(accs_q[entry]));
    assign entry_fix[entry]  = |entry_flip[entry];
  end

  assign scrub_we  = scrub_sel & ~commit_we & entry_fix;

  // Update the pending set, a write or a scrub clears a mark of the same cycle
  assign pending_d = (pending_q | read_mark) & ~(commit_we | scrub_sel);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_d;
    end
  end

  // Write the storage
  always_comb begin
    for (int unsigned entry = 0; entry < NUM_ACCS; entry++) begin
      kept[entry]   = scrub_sel[entry] ? accs_q[entry] ^ entry_flip[entry] : accs_q[entry];
      accs_d[entry] = commit_we[entry] ? commit_wdata[entry] : kept[entry];
    end
  end

  // Testbenches deposit upsets into the storage with force, which the linter counts as a second driver.
  /* verilator lint_off MULTIDRIVEN */
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accs_q <= '0;
    end else begin
      accs_q <= accs_d;
    end
  end
  /* verilator lint_on MULTIDRIVEN */

  assign scrub_busy_o = |pending_q;
  assign fix_o = |scrub_we;

  // Check port rules
  `COR_ASSERT_KNOWN(scrub_busy_known, scrub_busy_o)
  `COR_ASSERT(one_scrub, $onehot0(scrub_sel))
  `COR_ASSERT(scrub_after_write, (scrub_we & commit_we) == '0)
  `COR_COVER(scrub_written, |scrub_we)
  `COR_COVER(scrub_lost_to_write, |(scrub_sel & commit_we))

  for (genvar port = 0; port < NUM_RD; port++) begin : gen_read_check
    `COR_ASSERT(flags_known,
                !$isunknown(raddr_i[port]) |-> !$isunknown({rerr_o[port], rfatal_o[port]}))
    `COR_ASSERT(flags_exclusive, !$isunknown(raddr_i[port]) |-> !(rerr_o[port] && rfatal_o[port]))
  end

`ifndef SYNTHESIS
  for (genvar port = 0; port < NUM_WR; port++) begin : gen_write_check
    logic wins;

    // Find whether this port's write must land
    always_comb begin
      wins = wr_i[port].en;
      for (int unsigned later = port + 1; later < NUM_WR; later++) begin
        if (wr_i[later].en && (wr_i[later].addr == wr_i[port].addr)) begin
          wins = 1'b0;
        end
      end
    end

    `COR_ASSERT(enable_needs_armed, wr_i[port].en |-> wr_i[port].armed)
    `COR_ASSERT(armed_enabled_on_commit, commit_any && wr_i[port].armed |-> wr_i[port].en)
    `COR_ASSERT(commit_lands, wins |-> (accs_d[wr_i[port].addr] == port_wdata[port]))
  end
`endif

endmodule
