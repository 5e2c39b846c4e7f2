// General-purpose register file

module cor_regfile
  import cor_pkg::*;
  import cor_secded_pkg::*;
#(
    parameter int unsigned NUM_REGS = 64,
    parameter int unsigned NUM_RD   = 16,
    parameter int unsigned NUM_WR   = 8
) (
    input  logic                 clk_i,
    // Assertions use the reset in their disable clause, which the linter counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  reg_t    [NUM_RD-1:0] raddr_i,
    output word_t   [NUM_RD-1:0] rdata_o,
    output logic    [NUM_RD-1:0] rerr_o,
    output logic    [NUM_RD-1:0] rfatal_o,
    output chk32_t  [NUM_RD-1:0] rcheck_o,
    input  logic    [NUM_RD-1:0] rtaken_i,
    input  gpr_wr_t [NUM_WR-1:0] wr_i,
    output logic                 scrub_busy_o,
    output logic                 fix_o
);

  `include "cor_assert.svh"

  localparam int unsigned IDX_W = $clog2(NUM_REGS);

  `COR_STATIC_ASSERT(
      gen_regs_check,
      (NUM_REGS >= 2) && (NUM_REGS <= 2 ** REG_W) && ((NUM_REGS & (NUM_REGS - 1)) == 0),
      "cor_regfile needs a power-of-two register count up to 64")

  cw32_t [NUM_REGS-1:1]               regs_q;
  cw32_t [NUM_REGS-1:1]               regs_d;
  cw32_t [NUM_REGS-1:0]               entries;
  logic  [NUM_REGS-1:0]               row_armed;
  cw32_t [NUM_REGS-1:0]               row_wdata;
  logic                               commit_any;
  logic  [NUM_REGS-1:0]               commit_we;
  cw32_t [NUM_REGS-1:1]               kept;
  logic  [NUM_REGS-1:0]               pending_q;
  logic  [NUM_REGS-1:0]               pending_d;
  logic  [NUM_REGS-1:0]               read_mark;
  logic  [  NUM_RD-1:0][NUM_REGS-1:0] port_mark;
  logic  [NUM_REGS-1:0]               scrub_sel;
  logic  [NUM_REGS-1:0]               scrub_we;
  cw32_t                              scrub_cw;
  cw32_t                              scrub_flip;
  logic                               scrub_fix;
  cw32_t [  NUM_WR-1:0]               port_wdata;

  // Hold x0 as a constant zero codeword
  assign entries = {regs_q, cw32_t'(0)};

  // Read raw data and flag errors in parallel
  for (genvar port = 0; port < NUM_RD; port++) begin : gen_read
    logic               hit;
    logic   [IDX_W-1:0] idx;
    cw32_t              cw;
    chk32_t             syndrome;
    logic               fixable;

    if (NUM_REGS < 2 ** REG_W) begin : gen_range
      assign hit = (raddr_i[port][REG_W-1:IDX_W] == '0);
    end else begin : gen_full
      assign hit = 1'b1;
    end

    assign idx            = raddr_i[port][IDX_W-1:0];
    assign cw             = hit ? entries[idx] : '0;
    assign syndrome       = secded39_syndrome(cw);
    assign fixable        = |secded39_flip(syndrome);

    assign rdata_o[port]  = cw[XLEN-1:0];
    assign rerr_o[port]   = fixable;
    assign rfatal_o[port] = (syndrome != '0) && !fixable;
    assign rcheck_o[port] = cw[CW32_W-1:XLEN];

    // Mark the entry for a scrub once its flagged operand enters EX1
    // A read that is killed or held in RR must leave the entry alone. A scrub ahead of the
    // operand's final read would hand it a clean word, and the group would commit without the
    // withhold and the report that the error needs.
    always_comb begin
      port_mark[port] = '0;
      port_mark[port][idx] = fixable && rtaken_i[port];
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
    assign port_wdata[port] = wr_i[port].data ^ secded39_flip(secded39_syndrome(wr_i[port].data));
  end

  // Pick each row's write from the armed ports, the higher port wins
  // Rows and data come from the armed bits, which do not wait for the commit decision. A
  // committing group enables exactly its armed ports, so the OR of the enables strobes the rows.
  always_comb begin
    row_armed = '0;
    row_wdata = '0;
    for (int unsigned port = 0; port < NUM_WR; port++) begin
      for (int unsigned entry = 1; entry < NUM_REGS; entry++) begin
        if (wr_i[port].armed && (wr_i[port].addr == reg_t'(entry))) begin
          row_armed[entry] = 1'b1;
          row_wdata[entry] = port_wdata[port];
        end
      end
    end
  end

  // Strobe the armed rows on commit
  always_comb begin
    commit_any = 1'b0;
    for (int unsigned port = 0; port < NUM_WR; port++) begin
      commit_any |= wr_i[port].en;
    end
  end

  assign commit_we = row_armed & {NUM_REGS{commit_any}};

  // Pick the lowest pending entry
  always_comb begin
    scrub_sel = '0;
    for (int entry = NUM_REGS - 1; entry >= 1; entry--) begin
      if (pending_q[entry]) begin
        scrub_sel = '0;
        scrub_sel[entry] = 1'b1;
      end
    end
  end

  // Correct the picked entry
  always_comb begin
    scrub_cw = '0;
    for (int unsigned entry = 1; entry < NUM_REGS; entry++) begin
      scrub_cw |= {CW32_W{scrub_sel[entry]}} & regs_q[entry];
    end
  end

  assign scrub_flip = secded39_flip(secded39_syndrome(scrub_cw));
  assign scrub_fix  = |scrub_flip;
  assign scrub_we   = scrub_sel & ~commit_we & {NUM_REGS{scrub_fix}};

  // Update the pending set, a write or a scrub clears a mark of the same cycle
  assign pending_d  = (pending_q | read_mark) & ~(commit_we | scrub_sel) & ~NUM_REGS'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_d;
    end
  end

  // Write the storage
  // The picked entry is written back whether or not it needed a fix, so the select waits for
  // neither the syndrome nor the commit strobe. A clean word is written back unchanged.
  always_comb begin
    for (int unsigned entry = 1; entry < NUM_REGS; entry++) begin
      kept[entry]   = scrub_sel[entry] ? scrub_cw ^ scrub_flip : regs_q[entry];
      regs_d[entry] = commit_we[entry] ? row_wdata[entry] : kept[entry];
    end
  end

  // Testbenches deposit upsets into the storage with force, which the linter counts as a second driver.
  /* verilator lint_off MULTIDRIVEN */
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_q <= '0;
    end else begin
      regs_q <= regs_d;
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
  `COR_ASSERT(x0_pending_clear, !pending_q[0])

  for (genvar port = 0; port < NUM_RD; port++) begin : gen_read_check
    `COR_ASSERT(flags_known,
                !$isunknown(raddr_i[port]) |-> !$isunknown({rerr_o[port], rfatal_o[port]}))
    `COR_ASSERT(flags_exclusive, !$isunknown(raddr_i[port]) |-> !(rerr_o[port] && rfatal_o[port]))
    `COR_ASSERT(x0_reads_zero,
                (raddr_i[port] == '0) |-> (rdata_o[port] == '0) && !rerr_o[port] && !rfatal_o[port])
  end

`ifndef SYNTHESIS
  for (genvar port = 0; port < NUM_WR; port++) begin : gen_write_check
    logic wins;
    logic lands;

    // Find whether this port's write must land
    always_comb begin
      wins = wr_i[port].en && (wr_i[port].addr != '0);
      for (int unsigned later = port + 1; later < NUM_WR; later++) begin
        if (wr_i[later].en && (wr_i[later].addr == wr_i[port].addr)) begin
          wins = 1'b0;
        end
      end
      lands = 1'b0;
      for (int unsigned entry = 1; entry < NUM_REGS; entry++) begin
        if (wr_i[port].addr == reg_t'(entry)) begin
          lands = (regs_d[entry] == port_wdata[port]);
        end
      end
    end

    `COR_ASSERT(enable_needs_armed, wr_i[port].en |-> wr_i[port].armed)
    `COR_ASSERT(armed_enabled_on_commit, commit_any && wr_i[port].armed |-> wr_i[port].en)
    `COR_ASSERT(write_in_range,
                wr_i[port].en |-> ({1'b0, wr_i[port].addr} < (REG_W + 1)'(NUM_REGS)))
    `COR_ASSERT(commit_lands, wins |-> lands)
  end
`endif

endmodule
