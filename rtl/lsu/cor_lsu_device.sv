// Device port of the load-store unit

module cor_lsu_device
  import cor_pkg::*;
  import cor_lsu_pkg::*;
#(
    parameter  int unsigned NUM_MEM    = 2,
    parameter  int unsigned NUM_SLOTS  = 8,
    parameter  int unsigned SB_ENTRIES = 16,
    localparam int unsigned IDX_W      = $clog2(SB_ENTRIES)
) (
    input logic clk_i,
    // Assertions use the reset in their disable clause, which the linter counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // EX1 requests of both sides, slot addresses and group flags
    input mem_req_t [NUM_MEM-1:0] ex1_req_i,
    input mem_req_t [NUM_MEM-1:0] ex1_shadow_req_i,
    input word_t    [NUM_MEM-1:0] ex1_pc_i,
    input logic                   ex1_ecc_i,
    input logic                   ex1_leave_i,
    input logic                   hold_ex2_i,
    input logic                   kill_ex2_i,
    input logic                   machine_i,

    // State of the group in EX2 and of everything older
    input logic [MAX_SLOTS-1:0] ex2_exc_slots_i,
    input logic                 older_clear_i,

    // Store buffer, for the order of device stores against TCM stores
    input  logic [SB_ENTRIES-1:0] sb_valid_i,
    input  logic [     IDX_W-1:0] sb_tail_i,
    input  logic [   NUM_MEM-1:0] sb_alloc_i,
    output logic                  sb_drain_block_o,

    // Commit and flush
    input logic    [NUM_MEM-1:0] commit_st_i,
    input logic                  flush_i,
    // Only the bundle PC and the load flags of the record are read
    /* verilator lint_off UNUSEDSIGNAL */
    input commit_t               commit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  trap_i,

    // EX2 results of both sides
    output logic     [NUM_MEM-1:0] ex2_device_o,
    output logic     [NUM_MEM-1:0] ex2_shadow_device_o,
    output mem_rsp_t [NUM_MEM-1:0] ex2_rsp_o,
    output mem_rsp_t [NUM_MEM-1:0] ex2_shadow_rsp_o,
    output logic                   stall_o,
    output logic                   empty_o,

    // Reports
    output logic  hold_irq_o,
    output logic  write_err_o,
    output word_t write_err_addr_o,
    output logic  lost_o,

    // Device load toward the AXI master
    output logic      ld_valid_o,
    output word_t     ld_addr_o,
    output mem_size_e ld_size_o,
    output logic      ld_machine_o,
    input  logic      ld_ready_i,
    input  logic      ld_done_i,
    input  cw32_t     ld_data_i,
    input  logic      ld_err_i,

    // Device store toward the AXI master
    output logic      st_valid_o,
    output word_t     st_addr_o,
    output word_t     st_data_o,
    output mem_size_e st_size_o,
    output logic      st_machine_o,
    input  logic      st_ready_i,
    input  logic      st_done_i,
    input  logic      st_err_i
);

  `include "cor_assert.svh"

  localparam int unsigned QUEUE = 2;
  localparam int unsigned OFFSET_W = $clog2(4 * NUM_SLOTS);
  localparam int unsigned DTCM_WORD_W = cor_secded_pkg::DTCM_ADDR_W;

  // EX2 register, one copy per side
  logic [NUM_MEM-1:0] main_valid_q;
  logic [NUM_MEM-1:0] shadow_valid_q;
  logic [NUM_MEM-1:0] main_device_q;
  logic [NUM_MEM-1:0] shadow_device_q;
  mem_req_t [NUM_MEM-1:0] main_q;
  mem_req_t [NUM_MEM-1:0] shadow_q;
  word_t [NUM_MEM-1:0] pc_q;
  logic ecc_q;

  // Held response and its tag
  logic issued;
  logic held;
  logic held_err;
  logic [2:0] state_d;
  logic state_en;
  word_t tag_pc_q;
  word_t tag_addr_q;
  cw32_t held_cw_q;

  // Per port decisions
  logic [NUM_MEM-1:0] dev_load;
  logic [NUM_MEM-1:0] dev_store;
  logic [NUM_MEM-1:0] agree;
  logic [NUM_MEM-1:0] defer;
  logic [NUM_MEM-1:0] hit;
  logic [NUM_MEM-1:0] want;
  logic issue_clear;
  logic ld_take;
  logic drop;
  word_t issue_addr;
  mem_size_e issue_size;
  word_t issue_pc;

  // Store queue
  typedef struct packed {
    logic valid;
    logic committed;
    logic machine;
    mem_size_e size;
  } entry_ctl_t;

  entry_ctl_t [QUEUE-1:0] ctl_q;
  entry_ctl_t [QUEUE-1:0] ctl_d;
  cw64_t [QUEUE-1:0] payload_q;
  cw64_t [QUEUE-1:0] payload_d;
  logic [QUEUE-1:0][SB_ENTRIES-1:0] older_q;
  logic [QUEUE-1:0][SB_ENTRIES-1:0] older_d;
  logic [$clog2(QUEUE+1)-1:0] used;
  logic [$clog2(QUEUE+1)-1:0] wanted;
  logic queue_full;
  logic st_take;
  logic st_pop;
  logic head_ready;
  logic st_out;
  word_t out_addr_q;
  logic [QUEUE-1:0] has_older;
  logic ex2_leave;
  // A corrected head word goes out clean, so only the data and the fatal flag are read
  /* verilator lint_off UNUSEDSIGNAL */
  cor_secded_pkg::secded64_res_t head_res;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ex2_leave = !hold_ex2_i && !kill_ex2_i;

  // EX2 register

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q   <= '0;
      shadow_valid_q <= '0;
    end else if (kill_ex2_i) begin
      main_valid_q   <= '0;
      shadow_valid_q <= '0;
    end else if (!hold_ex2_i) begin
      for (int unsigned m = 0; m < NUM_MEM; m++) begin
        main_valid_q[m]   <= ex1_leave_i && ex1_req_i[m].valid;
        shadow_valid_q[m] <= ex1_leave_i && ex1_shadow_req_i[m].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!hold_ex2_i) begin
      ecc_q <= ex1_ecc_i;
      for (int unsigned m = 0; m < NUM_MEM; m++) begin
        main_q[m] <= ex1_req_i[m];
        shadow_q[m] <= ex1_shadow_req_i[m];
        pc_q[m] <= ex1_pc_i[m];
        main_device_q[m] <= addr_region(ex1_req_i[m].addr) == REGION_DEVICE;
        shadow_device_q[m] <= addr_region(ex1_shadow_req_i[m].addr) == REGION_DEVICE;
      end
    end
  end

  // Classify the EX2 accesses
  always_comb begin
    for (int unsigned m = 0; m < NUM_MEM; m++) begin
      dev_load[m] = main_valid_q[m] && main_device_q[m] && main_q[m].load;
      dev_store[m] = main_valid_q[m] && main_device_q[m] && main_q[m].store;
      agree[m] = !shadow_valid_q[m] || (shadow_q[m].addr == main_q[m].addr
                                         && shadow_q[m].size == main_q[m].size
                                         && shadow_q[m].load == main_q[m].load);
      hit[m] = held && tag_pc_q == pc_q[m] && tag_addr_q == main_q[m].addr && agree[m];
    end
  end

  // Defer a load that cannot issue in this pass
  // An older memory access of the same group must commit first, and a group with an operand ECC
  // flag, an older exception or a shadow address that disagrees is withheld or trapped in WB.
  // The load then leaves with an internal cause, the gate commits the slots before it and
  // fetches again from its slot.
  always_comb begin
    for (int unsigned m = 0; m < NUM_MEM; m++) begin
      logic older_access;
      logic older_exc;
      older_access = 1'b0;
      for (int unsigned other = 0; other < NUM_MEM; other++) begin
        if (other != m && main_valid_q[other] && (main_q[other].load || main_q[other].store)
            && main_q[other].slot < main_q[m].slot) begin
          older_access = 1'b1;
        end
      end
      older_exc = 1'b0;
      for (int unsigned s = 0; s < MAX_SLOTS; s++) begin
        if (ex2_exc_slots_i[s] && slot_t'(s) < main_q[m].slot) begin
          older_exc = 1'b1;
        end
      end
      defer[m] = dev_load[m] && !hit[m] && (older_access || older_exc || ecc_q || !agree[m]);
      want[m]  = dev_load[m] && !defer[m] && !hit[m];
    end
  end

  // Issue the oldest group's load once every older store has been acknowledged
  assign issue_clear = older_clear_i && (sb_valid_i == '0) && empty_o && !st_out;

  always_comb begin
    issue_addr = '0;
    issue_size = SIZE_W;
    issue_pc   = '0;
    for (int m = NUM_MEM - 1; m >= 0; m--) begin
      if (want[m]) begin
        issue_addr = main_q[m].addr;
        issue_size = main_q[m].size;
        issue_pc   = pc_q[m];
      end
    end
  end

  assign ld_valid_o   = (|want) && !issued && issue_clear && !kill_ex2_i;
  assign ld_addr_o    = issue_addr;
  assign ld_size_o    = issue_size;
  assign ld_machine_o = machine_i;
  assign ld_take      = ld_valid_o && ld_ready_i;

  // Drop the held response when its slot commits or a trap is taken
  always_comb begin
    drop = trap_i;
    if (commit_i.valid
        && commit_i.bundle_pc[XLEN-1:OFFSET_W] == tag_pc_q[XLEN-1:OFFSET_W]
        && commit_i.slot[tag_pc_q[OFFSET_W-1:2]].valid
        && commit_i.slot[tag_pc_q[OFFSET_W-1:2]].ld_en) begin
      drop = 1'b1;
    end
  end

  // Keep the issue state in three copies
  always_comb begin
    state_d  = {issued, held, held_err};
    state_en = 1'b0;
    if (ld_take) begin
      state_d  = 3'b100;
      state_en = 1'b1;
    end else if (issued && ld_done_i) begin
      state_d  = {1'b0, 1'b1, ld_err_i};
      state_en = 1'b1;
    end else if (held && drop) begin
      state_d  = 3'b000;
      state_en = 1'b1;
    end
  end

  cor_tmr_hold #(
      .WIDTH(3)
  ) u_state (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (state_en),
      .d_i   (state_d),
      .q_o   ({issued, held, held_err})
  );

  // Correct the held word in place
  // A replay reuses the held word, so a flip in it would otherwise withhold every replay until
  // the replay limit is reached.
  cor_secded_pkg::secded32_res_t held_res;
  assign held_res = cor_secded_pkg::secded39_check(held_cw_q);

  always_ff @(posedge clk_i) begin
    if (ld_take) begin
      tag_pc_q   <= issue_pc;
      tag_addr_q <= issue_addr;
    end
    if (issued && ld_done_i) begin
      held_cw_q <= ld_data_i;
    end else if (held && held_res.err && !held_res.fatal) begin
      held_cw_q <= cor_secded_pkg::secded39_encode(held_res.data);
    end
  end

  assign hold_irq_o = issued || held;

  // Hand the held word to both sides with each side's address folded in, as a bank word
  always_comb begin
    for (int unsigned m = 0; m < NUM_MEM; m++) begin
      ex2_rsp_o[m] = '0;
      ex2_shadow_rsp_o[m] = '0;
      ex2_rsp_o[m].exc_cause = EXC_LOAD_ACCESS;
      ex2_shadow_rsp_o[m].exc_cause = EXC_LOAD_ACCESS;
      if (defer[m]) begin
        ex2_rsp_o[m].valid = 1'b1;
        ex2_rsp_o[m].bank_cw = cor_secded_pkg::dtcm_encode('0, main_q[m].addr[DTCM_WORD_W+1:2]);
        ex2_rsp_o[m].exc_valid = 1'b1;
        ex2_rsp_o[m].exc_cause = EXC_DEVICE_RETRY;
        ex2_shadow_rsp_o[m].valid = 1'b1;
        ex2_shadow_rsp_o[m].bank_cw =
            cor_secded_pkg::dtcm_encode('0, shadow_q[m].addr[DTCM_WORD_W+1:2]);
        ex2_shadow_rsp_o[m].exc_valid = 1'b1;
        ex2_shadow_rsp_o[m].exc_cause = EXC_DEVICE_RETRY;
      end else if (hit[m]) begin
        ex2_rsp_o[m].valid = 1'b1;
        ex2_rsp_o[m].word = held_cw_q[XLEN-1:0];
        ex2_rsp_o[m].bank_cw = {
          held_cw_q[CW32_W-1:XLEN] ^ cor_secded_pkg::dtcm_addr_parity(
            main_q[m].addr[DTCM_WORD_W+1:2]
          ),
          held_cw_q[XLEN-1:0]
        };
        ex2_rsp_o[m].exc_valid = held_err;
        ex2_shadow_rsp_o[m].valid = 1'b1;
        ex2_shadow_rsp_o[m].word = held_cw_q[XLEN-1:0];
        ex2_shadow_rsp_o[m].bank_cw = {
          held_cw_q[CW32_W-1:XLEN] ^ cor_secded_pkg::dtcm_addr_parity(
            shadow_q[m].addr[DTCM_WORD_W+1:2]
          ),
          held_cw_q[XLEN-1:0]
        };
        ex2_shadow_rsp_o[m].exc_valid = held_err;
      end
    end
  end

  assign ex2_device_o = main_valid_q & main_device_q;
  assign ex2_shadow_device_o = shadow_valid_q & shadow_device_q;

  // Store queue

  always_comb begin
    used   = '0;
    wanted = '0;
    for (int unsigned e = 0; e < QUEUE; e++) begin
      used = used + ctl_q[e].valid;
    end
    for (int unsigned m = 0; m < NUM_MEM; m++) begin
      wanted = wanted + dev_store[m];
    end
  end

  assign queue_full = 32'(used) + 32'(wanted) > QUEUE;
  assign stall_o = (|(dev_load & ~defer & ~hit)) || queue_full;
  assign empty_o = used == '0;

  // Pop the head once the master takes it, mark commits in order, drop the rest on a flush,
  // then append the group's device stores in slot order
  always_comb begin
    logic [$clog2(NUM_MEM+1)-1:0] commits;
    int unsigned count;
    ctl_d = ctl_q;
    payload_d = payload_q;
    older_d = older_q;

    for (int unsigned e = 0; e < QUEUE; e++) begin
      older_d[e] = older_q[e] & sb_valid_i;
    end

    if (st_pop) begin
      for (int unsigned e = 0; e + 1 < QUEUE; e++) begin
        ctl_d[e] = ctl_d[e+1];
        payload_d[e] = payload_d[e+1];
        older_d[e] = older_d[e+1];
      end
      ctl_d[QUEUE-1] = '0;
    end

    commits = '0;
    for (int unsigned m = 0; m < NUM_MEM; m++) begin
      commits = commits + commit_st_i[m];
    end
    for (int unsigned e = 0; e < QUEUE; e++) begin
      if (ctl_d[e].valid && !ctl_d[e].committed && commits != '0) begin
        ctl_d[e].committed = 1'b1;
        commits = commits - 1'b1;
      end
    end

    if (flush_i) begin
      for (int unsigned e = 0; e < QUEUE; e++) begin
        if (!ctl_d[e].committed) begin
          ctl_d[e].valid = 1'b0;
        end
      end
    end

    count = 0;
    for (int unsigned e = 0; e < QUEUE; e++) begin
      count = count + 32'(ctl_d[e].valid);
    end
    if (ex2_leave && !flush_i) begin
      for (int unsigned m = 0; m < NUM_MEM; m++) begin
        if (dev_store[m] && count < QUEUE) begin
          ctl_d[count].valid = 1'b1;
          ctl_d[count].committed = 1'b0;
          ctl_d[count].machine = machine_i;
          ctl_d[count].size = main_q[m].size;
          payload_d[count] = cor_secded_pkg::secded72_encode({main_q[m].st_data, main_q[m].addr});
          older_d[count] = sb_valid_i;
          for (int unsigned other = 0; other < m; other++) begin
            if (sb_alloc_i[other]) begin
              older_d[count][sb_tail_i] = 1'b1;
            end
          end
          count = count + 1;
        end
      end
    end
  end

  for (genvar e = 0; e < QUEUE; e++) begin : gen_entry
    cor_tmr_hold #(
        .WIDTH($bits(entry_ctl_t))
    ) u_ctl (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (1'b1),
        .d_i   (ctl_d[e]),
        .q_o   (ctl_q[e])
    );
  end

  always_ff @(posedge clk_i) begin
    payload_q <= payload_d;
    older_q   <= older_d;
  end

  // Drain the head as a posted write after every older TCM store has left the buffer
  assign head_res = cor_secded_pkg::secded72_check(payload_q[0]);
  assign head_ready = ctl_q[0].valid && ctl_q[0].committed && older_q[0] == '0 && !st_out;
  assign st_valid_o = head_ready && !head_res.fatal;
  assign st_addr_o = head_res.data[XLEN-1:0];
  assign st_data_o = head_res.data[2*XLEN-1:XLEN];
  assign st_size_o = ctl_q[0].size;
  assign st_machine_o = ctl_q[0].machine;
  assign st_take = st_valid_o && st_ready_i;

  // Drop an uncorrectable head without a bus access, since its address cannot be trusted
  assign lost_o = head_ready && head_res.fatal;
  assign st_pop = st_take || lost_o;

  cor_tmr_hold #(
      .WIDTH(1)
  ) u_st_out (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (st_take || st_done_i),
      .d_i   (st_take),
      .q_o   (st_out)
  );

  // Keep the address of the store on the bus for its error record
  always_ff @(posedge clk_i) begin
    if (st_take) begin
      out_addr_q <= st_addr_o;
    end
  end

  assign write_err_addr_o = out_addr_q;

  // Hold back TCM drains younger than a queued device store
  // The buffer head is its oldest entry, so it is younger than a device store exactly when no
  // entry older than that store is still valid. The valid vector masks the older bits because
  // they clear a cycle after the drain.
  always_comb begin
    for (int unsigned e = 0; e < QUEUE; e++) begin
      has_older[e] = (older_q[e] & sb_valid_i) != '0;
    end
  end

  always_comb begin
    sb_drain_block_o = 1'b0;
    for (int unsigned e = 0; e < QUEUE; e++) begin
      if (ctl_q[e].valid && !has_older[e]) begin
        sb_drain_block_o = 1'b1;
      end
    end
  end

  assign write_err_o = st_out && st_done_i && st_err_i;

  // Checks
  `COR_ASSERT(one_load_wants_bus, $onehot0(want))
  `COR_ASSERT(response_only_when_issued, ld_done_i |-> issued)
  `COR_ASSERT(store_done_only_when_out, st_done_i |-> st_out)
  `COR_ASSERT(no_issue_behind_stores, ld_valid_o |-> empty_o && !st_out && sb_valid_i == '0)
  `COR_ASSERT(no_issue_when_disagreeing, ld_valid_o |-> (want & ~agree) == '0)
  `COR_ASSERT(held_until_commit, held && !drop && !ld_take |=> held)
  `COR_ASSERT(queue_in_order, !ctl_q[0].valid |-> !ctl_q[QUEUE-1].valid)
  `COR_ASSERT(device_store_after_older_drains, st_valid_o |-> !has_older[0])
  `COR_ASSERT(committed_before_uncommitted,
              ctl_q[QUEUE-1].valid && ctl_q[QUEUE-1].committed |-> ctl_q[0].committed)
  `COR_ASSERT_KNOWN(load_valid_known, ld_valid_o)
  `COR_ASSERT_KNOWN(store_valid_known, st_valid_o)
  `COR_ASSERT_KNOWN(stall_known, stall_o)

endmodule
