// Load-store unit testbench

module tb_lsu;

  import cor_pkg::*;

  parameter int unsigned NUM_MEM = 2;
  parameter int unsigned DTCM_BYTES = 16 * 1024;
  parameter int unsigned SB_ENTRIES = 16;
  parameter int unsigned RANDOM_GROUPS = 6000;

  localparam int unsigned WORDS = DTCM_BYTES / 4;
  localparam int unsigned BANKS = 8;
  localparam int unsigned BANK_WORDS = WORDS / BANKS;
  localparam int unsigned MACRO_WORDS = 2048;
  localparam int unsigned WINDOW = 48;
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned HANG_LIMIT = 2000;
  localparam word_t DEVICE_BASE = 32'h8000_0000;

  import "DPI-C" function int tb_lsu_macros(input string tag);
  import "DPI-C" context function int tb_lsu_peek(
    input string tag,
    input int column,
    input int row,
    input int index,
    output longint unsigned codeword
  );
  import "DPI-C" context function int tb_lsu_poke(
    input string tag,
    input int column,
    input int row,
    input int index,
    input longint unsigned codeword
  );

  // Reference code

  // Columns of the (39,32) code with the DTCM address fold, built from their definition
  logic [6:0] data_col[32];
  logic [6:0] addr_col[17];

  function automatic void build_columns();
    int data_count = 0;
    addr_col = '{
        7'h6a,
        7'h56,
        7'h4b,
        7'h41,
        7'h55,
        7'h65,
        7'h48,
        7'h5c,
        7'h66,
        7'h69,
        7'h60,
        7'h50,
        7'h72,
        7'h44,
        7'h42,
        7'h53,
        7'h4d
    };
    for (int value = 1; value < 128; value++) begin
      if ($countones(value) == 3 && data_count < 32) begin
        data_col[data_count] = 7'(value);
        data_count++;
      end
    end
  endfunction

  function automatic logic [6:0] ref_check_bits(logic [31:0] data, int waddr);
    logic [6:0] check = '0;
    for (int j = 0; j < 32; j++) begin
      if (data[j]) check ^= data_col[j];
    end
    for (int k = 0; k < 17; k++) begin
      if (((waddr >> k) & 1) != 0) check ^= addr_col[k];
    end
    return check;
  endfunction

  function automatic logic [38:0] ref_encode(logic [31:0] data, int waddr);
    return {ref_check_bits(data, waddr), data};
  endfunction

  // Decode: 0 clean, 1 corrected, 2 uncorrectable
  function automatic int ref_decode(logic [38:0] cw, int waddr, output logic [31:0] data);
    logic [6:0] syndrome = cw[38:32] ^ ref_check_bits(cw[31:0], waddr);
    data = cw[31:0];
    if (syndrome == 0) return 0;
    if ($countones(syndrome) == 1) return 1;
    for (int j = 0; j < 32; j++) begin
      if (syndrome == data_col[j]) begin
        data[j] = ~data[j];
        return 1;
      end
    end
    return 2;
  endfunction

  // DUT

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  mem_req_t [NUM_MEM-1:0] ex1_req;
  logic hold_ex1;
  logic kill_ex1;
  logic hold_ex2;
  logic kill_ex2;
  logic stall_ex2;
  mem_rsp_t [NUM_MEM-1:0] ex2_rsp;
  mem_req_t [NUM_MEM-1:0] ex1_shadow_req;
  mem_rsp_t [NUM_MEM-1:0] ex2_shadow_rsp;
  int shadow_differences = 0;
  bit shadow_fault = 0;
  bit shadow_port0_other = 0;
  logic [NUM_MEM-1:0] commit_st;
  logic [NUM_MEM-1:0] commit_dev_st;
  logic flush;
  logic step;
  logic replay_window;
  logic sb_stall;
  logic sb_empty;
  logic sb_uncommitted;
  logic sb_fatal;
  logic tcm_init;
  logic init_busy;
  logic dma_valid = 1'b0;
  cor_bus_pkg::dma_beat_t dma_beat = '0;
  logic dma_ready;
  logic dma_done_valid;
  cor_bus_pkg::dma_done_t dma_done;
  logic dma_idle;
  logic lrw_rd;
  logic [REG_ADDR_W-1:0] lrw_rd_addr;
  cor_bus_pkg::dev_req_t dev_req;
  cor_bus_pkg::dev_rsp_t dev_rsp = '0;
  logic dev_write_err;
  word_t dev_err_addr;

  always #5 clk = ~clk;

  cor_lsu #(
      .NUM_MEM   (NUM_MEM),
      .DTCM_BYTES(DTCM_BYTES),
      .SB_ENTRIES(SB_ENTRIES)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .ex1_req_i       (ex1_req),
      .ex1_shadow_req_i(ex1_shadow_req),
      .hold_ex1_i      (hold_ex1),
      .kill_ex1_i      (kill_ex1),
      .hold_ex2_i      (hold_ex2),
      .kill_ex2_i      (kill_ex2),
      .stall_ex2_o     (stall_ex2),
      .ex2_rsp_o       (ex2_rsp),
      .ex2_shadow_rsp_o(ex2_shadow_rsp),
      .commit_st_i     (commit_st),
      .flush_i         (flush),
      .step_i          (step),
      .drain_pause_i   (1'b0),
      .replay_window_i (replay_window),
      .sb_stall_o      (sb_stall),
      .sb_empty_o      (sb_empty),
      .sb_uncommitted_o(sb_uncommitted),
      .sb_fatal_o      (sb_fatal),
      .tcm_init_i      (tcm_init),
      .tcm_block_i     (1'b0),
      .dtcm_init_busy_o(init_busy),
      .dma_valid_i     (dma_valid),
      .dma_beat_i      (dma_beat),
      .dma_ready_o     (dma_ready),
      .dma_done_valid_o(dma_done_valid),
      .dma_done_o      (dma_done),
      .dma_idle_o      (dma_idle),
      .lrw_clear_i     (1'b1),
      .lrw_rd_o        (lrw_rd),
      .lrw_rd_write_o  (),
      .lrw_rd_addr_o   (lrw_rd_addr),
      .lrw_rd_gnt_i    (1'b1),
      .lrw_rd_data_i   ('0),
      .lrw_rd_err_i    (1'b1),
      .ex1_pc_i        ('0),
      .ex1_ecc_i       (1'b0),
      .machine_i       (1'b1),
      .ex2_exc_slots_i ('0),
      .older_clear_i   (1'b1),
      .entry_wait_i    (1'b0),
      .commit_dev_st_i (commit_dev_st),
      .commit_i        ('0),
      .trap_i          (1'b0),
      .dev_cut_o       (),
      .dev_hold_irq_o  (),
      .dev_write_err_o (dev_write_err),
      .dev_err_addr_o  (dev_err_addr),
      .dev_req_o       (dev_req),
      .dev_rsp_i       (dev_rsp)
  );

  // Pipeline model

  typedef struct {
    int        id;
    bit        ld[2];
    bit        st[2];
    bit        dev[2];
    mem_size_e size[2];
    word_t     addr[2];
    word_t     data[2];
    bit        second;
    bit        trap;
    int        trap_port;
    bit        mismatch;
    bit        replay_head;
  } group_t;

  typedef struct {
    bit     valid;
    group_t grp;
    bit     ecc;
  } stage_t;

  typedef struct {
    bit         device;
    int         waddr;
    logic [3:0] strb;
    word_t      addr;
    word_t      data;
  } store_t;

  group_t issue_q[$];
  stage_t rr;
  stage_t ex1;
  stage_t ex2;
  stage_t ck;
  stage_t wb;
  bit ex1_new;
  bit mispredict_q;
  bit div_stall_q;
  bit stall_ck_q;
  bit window_q;
  bit hold_window = 0;
  int window_cycles;

  word_t arch_mem[WORDS];
  store_t pending[$];

  // Committed stores in program order, until they leave the buffer
  store_t leaving[$];

  // Values each word held since the last reset, any of which may survive a reset
  word_t history[int][$];

  // Knobs
  int p_stall_ck = 0;
  int p_div = 0;
  int p_mispredict = 0;
  int p_mismatch = 0;
  int p_trap = 0;
  int p_inject = 0;
  int p_device = 0;
  int p_bus_wait = 0;

  // Statistics
  int cycle = 0;
  int loads_checked = 0;
  int stores_committed = 0;
  int ex2_stall_cycles = 0;
  int sb_stall_cycles = 0;
  int step_low_in_wait = 0;
  int ecc_replays = 0;
  int injections = 0;
  int flushes = 0;
  int errors = 0;
  int last_progress = 0;
  int next_id = 0;
  int directed_ex2_stalls = 0;
  bit watch_no_stall = 0;
  int fwd_errors = 0;
  int bank_wait_cycles = 0;
  int device_writes = 0;
  int device_errors = 0;

  // DMA writes of whole beats, one in flight at a time
  bit dma_on = 0;
  int dma_first = 0;
  int dma_beats = 0;
  bit dma_busy = 0;
  bit dma_taken = 0;
  int dma_start;
  int dma_waddr[4];
  word_t dma_data[4];
  int dma_written = 0;
  int dma_latency_max = 0;
  int dma_old_loads = 0;
  int dma_new_loads = 0;

  // Drain timing probe
  bit probe_on = 0;
  int probe_bank = 0;
  int probe_leave = -1;
  int probe_write = -1;

  function automatic int word_index(word_t addr);
    return int'((addr - DTCM_BASE) >> 2);
  endfunction

  function automatic bit has_store(group_t g);
    return g.st[0] || g.st[1];
  endfunction

  function automatic bit has_mem(group_t g);
    return g.st[0] || g.st[1] || g.ld[0] || g.ld[1];
  endfunction

  function automatic group_t empty_group();
    group_t g;
    g.id = next_id;
    next_id++;
    for (int m = 0; m < 2; m++) begin
      g.ld[m]   = 0;
      g.st[m]   = 0;
      g.dev[m]  = 0;
      g.size[m] = SIZE_W;
      g.addr[m] = DTCM_BASE;
      g.data[m] = '0;
    end
    g.second      = 0;
    g.trap        = 0;
    g.trap_port   = 0;
    g.mismatch    = 0;
    g.replay_head = 0;
    return g;
  endfunction

  // Data as the lane sends it, already on its byte lanes
  function automatic word_t lane_data(mem_size_e size, word_t addr, word_t value);
    unique case (size)
      SIZE_B:  return word_t'(value[7:0]) << (8 * addr[1:0]);
      SIZE_H:  return word_t'(value[15:0]) << (16 * addr[1]);
      default: return value;
    endcase
  endfunction

  function automatic void set_op(ref group_t g, input int port, input bit is_store,
                                 input mem_size_e size, input int word, input int byte_offset,
                                 input word_t value);
    g.ld[port]   = !is_store;
    g.st[port]   = is_store;
    g.dev[port]  = 0;
    g.size[port] = size;
    g.addr[port] = DTCM_BASE + word_t'(word * 4 + byte_offset);
    g.data[port] = is_store ? lane_data(size, g.addr[port], value) : '0;
  endfunction

  // Device store of one group port, on the byte lanes of its address
  function automatic void set_device_store(ref group_t g, input int port, input mem_size_e size,
                                           input int offset, input word_t value);
    set_op(g, port, 1, size, 0, 0, '0);
    g.dev[port]  = 1;
    g.addr[port] = DEVICE_BASE + word_t'(offset);
    g.data[port] = lane_data(size, g.addr[port], value);
  endfunction

  // Memory as the load must see it: committed state, then every older store in order
  function automatic word_t spec_word(int waddr);
    word_t value = arch_mem[waddr];
    foreach (pending[i]) begin
      if (!pending[i].device && pending[i].waddr == waddr) begin
        for (int b = 0; b < 4; b++) begin
          if (pending[i].strb[b]) value[8*b+:8] = pending[i].data[8*b+:8];
        end
      end
    end
    return value;
  endfunction

  function automatic void commit_one();
    store_t s;
    if (pending.size() == 0) begin
      $display("ERROR: commit with no pending store");
      errors++;
      return;
    end
    s = pending.pop_front();
    leaving.push_back(s);
    stores_committed++;
    if (s.device) return;
    history[s.waddr].push_back(arch_mem[s.waddr]);
    for (int b = 0; b < 4; b++) begin
      if (s.strb[b]) arch_mem[s.waddr][8*b+:8] = s.data[8*b+:8];
    end
  endfunction

  // Check the load data of a group leaving EX2 and allocate its stores
  function automatic void leave_ex2(ref stage_t stage);
    word_t expected;
    word_t got;
    word_t mask;
    logic [31:0] corrected;
    int waddr;
    int status;
    bit merge;
    for (int m = 0; m < NUM_MEM; m++) begin
      if (stage.grp.ld[m]) begin
        waddr = word_index(stage.grp.addr[m]);
        mask  = '0;
        for (int b = 0; b < 4; b++) begin
          if (size_strb(stage.grp.size[m], stage.grp.addr[m][1:0]) [b]) mask[8*b+:8] = 8'hff;
        end
        status = ref_decode(ex2_rsp[m].bank_cw, waddr, corrected);
        if (!ex2_rsp[m].valid) begin
          $display("ERROR: cycle %0d group %0d port %0d load without response", cycle,
                   stage.grp.id, m);
          errors++;
        end
        if (ex2_rsp[m].exc_valid || status == 2) begin
          $display("ERROR: cycle %0d group %0d port %0d uncorrectable load", cycle, stage.grp.id,
                   m);
          errors++;
        end
        if (ex2_rsp[m].fwd_err) fwd_errors++;
        if (status == 1 || ex2_rsp[m].fwd_err) begin
          stage.ecc = 1;
          continue;
        end
        expected = spec_word(waddr);
        merge = stage.grp.st[0] && !stage.grp.dev[0];
        if (m == 1 && merge && word_index(stage.grp.addr[0]) == waddr) begin
          for (int b = 0; b < 4; b++) begin
            if (size_strb(stage.grp.size[0], stage.grp.addr[0][1:0]) [b]) begin
              expected[8*b+:8] = stage.grp.data[0][8*b+:8];
            end
          end
        end
        got = ex2_rsp[m].word;
        if (dma_busy && dma_covers(waddr) && (got & mask) !== (expected & mask)) begin
          expected = dma_data[waddr % 4];
          if ((got & mask) === (expected & mask)) dma_new_loads++;
        end else if (dma_busy && dma_covers(waddr)) begin
          dma_old_loads++;
        end
        if ((got & mask) !== (expected & mask)) begin
          $display("ERROR: cycle %0d group %0d port %0d load 0x%08x got 0x%08x expected 0x%08x",
                   cycle, stage.grp.id, m, stage.grp.addr[m], got & mask, expected & mask);
          errors++;
        end
        loads_checked++;
      end
    end
    for (int m = 0; m < NUM_MEM; m++) begin
      if (stage.grp.st[m]) begin
        store_t s;
        s.device = stage.grp.dev[m];
        s.waddr  = s.device ? -1 : word_index(stage.grp.addr[m]);
        s.strb   = size_strb(stage.grp.size[m], stage.grp.addr[m][1:0]);
        s.addr   = stage.grp.addr[m];
        s.data   = stage.grp.data[m];
        pending.push_back(s);
      end
    end
  endfunction

  // Decide the fate of a group in WB
  function automatic bit wb_withholds(stage_t stage);
    return stage.valid && (stage.ecc || stage.grp.mismatch || stage.grp.trap);
  endfunction

  function automatic logic [NUM_MEM-1:0] wb_commits(stage_t stage);
    logic [NUM_MEM-1:0] commits = '0;
    if (!stage.valid) return '0;
    for (int m = 0; m < NUM_MEM; m++) begin
      if (stage.grp.st[m]) begin
        if (!wb_withholds(stage)) commits[m] = 1'b1;
        else if (!stage.ecc && !stage.grp.mismatch && stage.grp.trap && m < stage.grp.trap_port)
          commits[m] = 1'b1;
      end
    end
    return commits;
  endfunction

  function automatic logic [NUM_MEM-1:0] device_ports(stage_t stage);
    logic [NUM_MEM-1:0] ports = '0;
    for (int m = 0; m < NUM_MEM; m++) ports[m] = stage.valid && stage.grp.dev[m];
    return ports;
  endfunction

  // DMA beats

  function automatic bit dma_covers(int waddr);
    return waddr >= dma_waddr[0] && waddr <= dma_waddr[3];
  endfunction

  // Hand over a full-word write beat of random data over words 4 * beat to 4 * beat + 3
  function automatic void dma_send(int beat);
    cor_bus_pkg::dma_beat_t b = '0;
    b.write     = 1'b1;
    b.addr      = cor_bus_pkg::beat_addr_t'(beat);
    b.fold_addr = cor_bus_pkg::beat_addr_t'(beat);
    b.words     = '1;
    for (int k = 0; k < 4; k++) begin
      dma_waddr[k]  = 4 * beat + k;
      dma_data[k]   = $urandom();
      b.wdata[k]    = ref_encode(dma_data[k], dma_waddr[k]);
      b.wstrb[k]    = 4'hf;
    end
    b.par     = cor_bus_pkg::dma_beat_parity(b);
    dma_beat  = b;
    dma_valid = 1'b1;
    dma_busy  = 1;
    dma_start = cycle;
  endfunction

  // The words count as written at the beat's completion, and until then a load may return
  // either value
  always @(posedge clk) dma_taken <= dma_valid && dma_ready;

  always @(negedge clk) begin
    if (dma_taken) dma_valid = 1'b0;
    if (rst_n && dma_busy && !dma_valid && dma_done_valid) begin
      if (dma_done.err) begin
        $display("ERROR: cycle %0d DMA write of word %0d answered an error", cycle, dma_waddr[0]);
        errors++;
      end
      for (int k = 0; k < 4; k++) arch_mem[dma_waddr[k]] = dma_data[k];
      dma_latency_max = cycle - dma_start > dma_latency_max ? cycle - dma_start : dma_latency_max;
      dma_written++;
      dma_busy = 0;
    end
    if (rst_n && dma_on && !dma_busy) dma_send(dma_first / 4 + 2 * $urandom_range(dma_beats - 1));
  end

  // Control seen by the DUT

  assign hold_ex1      = stall_ex2 || div_stall_q || stall_ck_q;
  assign hold_ex2      = stall_ex2 || stall_ck_q;
  assign flush         = wb_withholds(wb);
  assign commit_st     = wb_commits(wb) & ~device_ports(wb);
  assign commit_dev_st = wb_commits(wb) & device_ports(wb);
  assign kill_ex1      = flush || mispredict_q;
  assign kill_ex2      = flush;
  assign step          = !(ex1.valid && ex1.grp.second && ex1_new);
  assign replay_window = window_q || hold_window;

  always_comb begin
    for (int m = 0; m < NUM_MEM; m++) begin
      ex1_req[m]         = '0;
      ex1_req[m].valid   = ex1.valid && (ex1.grp.ld[m] || ex1.grp.st[m]);
      ex1_req[m].load    = ex1.grp.ld[m];
      ex1_req[m].store   = ex1.grp.st[m];
      ex1_req[m].size    = ex1.grp.size[m];
      ex1_req[m].addr    = ex1.grp.addr[m];
      ex1_req[m].st_data = ex1.grp.data[m];
      ex1_req[m].slot    = slot_t'(m);
    end
    ex1_shadow_req = ex1_req;
    if (shadow_port0_other) begin
      ex1_shadow_req[0] = '0;
    end
  end

  // Compare the two sides of every load, which only a forced fault may break
  always @(negedge clk) begin
    if (rst_n) begin
      for (int m = 0; m < NUM_MEM; m++) begin
        if (ex2_rsp[m].valid && ex2_shadow_rsp[m] != ex2_rsp[m]) begin
          shadow_differences++;
          if (!shadow_fault) begin
            $display("ERROR: shadow load response differs on port %0d at cycle %0d", m, cycle);
            errors++;
          end
        end
      end
    end
  end

  // Stores leave the buffer in commit order: DTCM entries through the drain, device entries to
  // the bus. The device takes a write when ready and answers a few cycles later.
  int bus_countdown = 0;
  int slow_response = 0;

  always @(negedge clk) begin
    dev_rsp.st_done  = 1'b0;
    dev_rsp.st_err   = 1'b0;
    dev_rsp.st_ready = p_bus_wait == 0 || $urandom_range(99) >= p_bus_wait;
    if (!rst_n) begin
      leaving.delete();
      bus_countdown = 0;
    end else begin
      if (dut.drain_pop) begin
        if (leaving.size() == 0 || leaving[0].device) begin
          $display("ERROR: cycle %0d a DTCM entry drained out of order", cycle);
          errors++;
        end else begin
          void'(leaving.pop_front());
        end
      end
      if (dev_req.st_valid && dev_rsp.st_ready) begin
        logic [3:0] strb;
        strb = size_strb(dev_req.st_size, dev_req.st_addr[1:0]);
        if (leaving.size() == 0 || !leaving[0].device) begin
          $display("ERROR: cycle %0d a device store reached the bus out of order", cycle);
          errors++;
        end else if (dev_req.st_addr != leaving[0].addr || dev_req.st_data != leaving[0].data
                     || strb != leaving[0].strb) begin
          $display("ERROR: cycle %0d device store 0x%08x to 0x%08x, expected 0x%08x to 0x%08x",
                   cycle, dev_req.st_data, dev_req.st_addr, leaving[0].data, leaving[0].addr);
          errors++;
          void'(leaving.pop_front());
        end else begin
          void'(leaving.pop_front());
        end
        device_writes++;
        bus_countdown = slow_response > 0 ? slow_response : 1 + $urandom_range(5);
      end else if (bus_countdown > 0) begin
        bus_countdown--;
        if (bus_countdown == 0) begin
          dev_rsp.st_done = 1'b1;
          dev_rsp.st_err  = $urandom_range(9) == 0;
          if (dev_rsp.st_err) device_errors++;
        end
      end
    end
  end

  // One clock of the model

  task automatic advance();
    bit hold_ck;
    bit kill_ck;
    bit kill_rr;
    bit hold_rr;
    stage_t bubble;
    stage_t wb_n;
    stage_t ck_n;
    stage_t ex2_n;
    stage_t ex1_n;
    stage_t rr_n;
    bit ex1_new_n;
    bit mispredict_n;
    group_t requeue[$];

    bubble.valid = 0;
    bubble.ecc   = 0;
    hold_ck      = stall_ck_q;
    kill_ck      = flush;
    kill_rr      = flush || mispredict_q;
    hold_rr      = hold_ex1;

    if (stall_ex2) ex2_stall_cycles++;
    if (|dut.main_pend) bank_wait_cycles++;
    if (sb_stall) sb_stall_cycles++;
    if (stall_ex2 && !step) step_low_in_wait++;
    if (watch_no_stall && stall_ex2) directed_ex2_stalls++;
    if (probe_on && ex1.valid && !hold_ex1 && !kill_ex1 && ex1.grp.st[0]) probe_leave = cycle;
    if (probe_on && probe_write < 0 && dut.u_dtcm.req_i[probe_bank] && dut.u_dtcm.we_i[probe_bank])
      probe_write = cycle;

    // Commit or withhold in WB
    for (int m = 0; m < NUM_MEM; m++) begin
      if (commit_st[m] || commit_dev_st[m]) commit_one();
    end
    if (wb.valid) last_progress = cycle;
    if (flush) begin
      flushes++;
      if (wb.ecc) ecc_replays++;
      pending.delete();
      if (!wb.grp.trap || wb.ecc || wb.grp.mismatch) begin
        requeue.push_back(wb.grp);
        if (ck.valid) requeue.push_back(ck.grp);
        if (ex2.valid) requeue.push_back(ex2.grp);
        if (ex1.valid) requeue.push_back(ex1.grp);
        if (rr.valid) requeue.push_back(rr.grp);
        for (int i = requeue.size() - 1; i >= 0; i--) begin
          group_t g = requeue[i];
          g.mismatch    = 0;
          g.trap        = 0;
          g.replay_head = i == 0;
          issue_q.push_front(g);
        end
      end
    end

    // Leave EX2
    if (ex2.valid && !hold_ex2 && !kill_ex2) leave_ex2(ex2);

    // Advance the stages
    wb_n  = (ck.valid && !hold_ck && !kill_ck) ? ck : bubble;
    ck_n  = kill_ck ? bubble : (hold_ck ? ck : ((!hold_ex2 && ex2.valid) ? ex2 : bubble));
    ex2_n = kill_ex2 ? bubble : (hold_ex2 ? ex2 : ((!hold_ex1 && !kill_ex1) ? ex1 : bubble));
    if (!ex2_n.valid) ex2_n = bubble;
    ex1_new_n = 0;
    if (kill_ex1) ex1_n = bubble;
    else if (hold_ex1) ex1_n = ex1;
    else begin
      ex1_n     = kill_rr ? bubble : rr;
      ex1_new_n = ex1_n.valid;
    end
    if (ex1_n.valid) ex1_n.ecc = 0;

    // A mispredict is raised when the branch group leaves EX1
    mispredict_n = ex1.valid && !hold_ex1 && !kill_ex1 && !ex1.grp.second &&
        ($urandom_range(999) < p_mispredict);

    // Issue from D unless a store meets a full buffer
    if (kill_rr) rr_n = bubble;
    else if (hold_rr) rr_n = rr;
    else begin
      rr_n = bubble;
      if (!flush && issue_q.size() > 0 && !(has_store(issue_q[0]) && sb_stall)) begin
        rr_n.valid = 1;
        rr_n.ecc   = 0;
        rr_n.grp   = issue_q.pop_front();
      end
    end

    // Keep the replay window open until the replayed group leaves EX1
    if (flush) begin
      window_q      <= 1;
      window_cycles <= 0;
    end else if ((ex1.valid && ex1.grp.replay_head && (!hold_ex1 || kill_ex1))
                 || window_cycles > 16) begin
      window_q <= 0;
    end else begin
      window_cycles <= window_cycles + 1;
    end

    // Withhold decisions travel with the group
    if (wb_n.valid && $urandom_range(999) < p_mismatch) wb_n.grp.mismatch = 1;
    if (wb_n.valid && !wb_n.grp.mismatch && $urandom_range(999) < p_trap) begin
      wb_n.grp.trap      = 1;
      wb_n.grp.trap_port = $urandom_range(NUM_MEM);
    end

    wb           <= wb_n;
    ck           <= ck_n;
    ex2          <= ex2_n;
    ex1          <= ex1_n;
    rr           <= rr_n;
    ex1_new      <= ex1_new_n;
    mispredict_q <= mispredict_n;
    div_stall_q  <= ex1_n.valid && ($urandom_range(999) < p_div);
    stall_ck_q   <= $urandom_range(999) < p_stall_ck;
  endtask

  // Memory access by the hooks

  function automatic longint unsigned peek_word(int waddr);
    longint unsigned cw;
    int bank = waddr % BANKS;
    int index = waddr / BANKS;
    if (tb_lsu_peek("dtcm", bank, index / MACRO_WORDS, index % MACRO_WORDS, cw) == 0) begin
      $fatal(1, "FAIL: no DTCM macro holds word %0d", waddr);
    end
    return cw;
  endfunction

  function automatic void poke_word(int waddr, longint unsigned cw);
    int bank = waddr % BANKS;
    int index = waddr / BANKS;
    if (tb_lsu_poke("dtcm", bank, index / MACRO_WORDS, index % MACRO_WORDS, cw) == 0) begin
      $fatal(1, "FAIL: no DTCM macro holds word %0d", waddr);
    end
  endfunction

  // Flip one bit of a clean word, never making a double error
  function automatic void inject(int waddr, int bit_index);
    logic [31:0] data;
    longint unsigned cw = peek_word(waddr);
    if (ref_decode(cw[38:0], waddr, data) != 0) return;
    poke_word(waddr, cw ^ (64'd1 << bit_index));
    injections++;
  endfunction

  // Stimulus

  function automatic int random_word();
    return $urandom_range(WINDOW - 1);
  endfunction

  function automatic group_t random_group();
    group_t g = empty_group();
    for (int m = 0; m < NUM_MEM; m++) begin
      int kind = $urandom_range(99);
      mem_size_e size = mem_size_e'($urandom_range(2));
      int offset = (size == SIZE_B) ? $urandom_range(
          3
      ) : (size == SIZE_H) ? 2 * $urandom_range(
          1
      ) : 0;
      if (kind < 40) set_op(g, m, 0, size, random_word(), offset, '0);
      else if (kind < 80) set_op(g, m, 1, size, random_word(), offset, $urandom());
      if (p_device > 0 && $urandom_range(99) < p_device) begin
        set_device_store(g, m, size, 4 * $urandom_range(3) + offset, $urandom());
      end
    end
    return g;
  endfunction

  function automatic group_t second_group();
    group_t g = empty_group();
    g.second = 1;
    return g;
  endfunction

  task automatic run_cycles(int count);
    repeat (count) begin
      @(posedge clk);
      advance();
      cycle++;
      if (cycle > WATCHDOG) $fatal(1, "FAIL: watchdog after %0d cycles", cycle);
      if (cycle - last_progress > HANG_LIMIT) begin
        $fatal(1, "FAIL: no group reached WB for %0d cycles (stall_ex2 %0b)", HANG_LIMIT,
               stall_ex2);
      end
      #1;
      if (p_inject > 0 && $urandom_range(999) < p_inject) begin
        inject(random_word(), $urandom_range(38));
      end
    end
  endtask

  // Run until every group has left and the buffer is empty
  task automatic settle();
    int guard = 0;
    while (issue_q.size() > 0 || rr.valid || ex1.valid || ex2.valid || ck.valid || wb.valid
           || !sb_empty) begin
      run_cycles(1);
      last_progress = cycle;
      guard++;
      if (guard > 20000) $fatal(1, "FAIL: pipeline does not drain");
    end
    run_cycles(8);
  endtask

  task automatic quiet();
    p_stall_ck   = 0;
    p_div        = 0;
    p_mispredict = 0;
    p_mismatch   = 0;
    p_trap       = 0;
    p_inject     = 0;
  endtask

  // Compare every DTCM word with the reference memory
  task automatic check_memory(string label);
    int bad = 0;
    for (int w = 0; w < WORDS; w++) begin
      logic [31:0] data;
      longint unsigned cw = peek_word(w);
      int status = ref_decode(cw[38:0], w, data);
      if (status == 2 || data !== arch_mem[w]) begin
        if (bad < 8) begin
          $display("ERROR: %s word %0d holds 0x%08x (status %0d), expected 0x%08x", label, w, data,
                   status, arch_mem[w]);
        end
        bad++;
      end
    end
    errors += bad;
    $display("  %s: DTCM compared, %0d bad words", label, bad);
  endtask

  task automatic expect_true(bit condition, string what);
    if (!condition) begin
      $display("ERROR: %s", what);
      errors++;
    end
  endtask

  // Directed cases

  task automatic case_slow_device();
    group_t g;
    int stalls_before = ex2_stall_cycles;
    int writes_before = device_writes;
    $display("case: load behind a partial overlap that waits for slow device write responses");
    slow_response = 300;
    for (int i = 0; i < 3; i++) begin
      g = empty_group();
      set_device_store(g, 0, SIZE_W, 16 + 4 * i, 32'h1357_0000 + i);
      issue_q.push_back(g);
    end
    g = empty_group();
    set_op(g, 0, 1, SIZE_B, 40, 1, 32'h0000005c);
    issue_q.push_back(g);
    g = empty_group();
    set_op(g, 0, 0, SIZE_W, 40, 0, '0);
    issue_q.push_back(g);
    settle();
    slow_response = 0;
    expect_true(device_writes == writes_before + 3, "the device stores did not all go out");
    expect_true(ex2_stall_cycles > stalls_before + 2 * 300,
                "the load did not wait for the device write responses");
  endtask

  // Split bundles skip steps while the first store waits for its response, and the second store
  // then waits for as many further steps after that response
  task automatic case_slow_device_steps();
    group_t g;
    int stalls_before = ex2_stall_cycles;
    int writes_before = device_writes;
    $display("case: load behind device stores whose responses are owed in skipped steps");
    slow_response = 500;
    g = empty_group();
    set_device_store(g, 0, SIZE_W, 48, 32'h2468_0001);
    issue_q.push_back(g);
    repeat (120) begin
      issue_q.push_back(empty_group());
      issue_q.push_back(second_group());
    end
    g = empty_group();
    set_device_store(g, 0, SIZE_W, 52, 32'h2468_0002);
    issue_q.push_back(g);
    g = empty_group();
    set_op(g, 0, 1, SIZE_B, 44, 2, 32'h000000c3);
    issue_q.push_back(g);
    g = empty_group();
    set_op(g, 0, 0, SIZE_W, 44, 0, '0);
    issue_q.push_back(g);
    settle();
    slow_response = 0;
    expect_true(device_writes == writes_before + 2, "the device stores did not both go out");
    expect_true(ex2_stall_cycles > stalls_before + 64,
                "the load did not wait for the owed steps");
  endtask

  task automatic case_partial_overlap();
    group_t g;
    int stalls_before = ex2_stall_cycles;
    $display("case: byte store then word load of the same word");
    g = empty_group();
    set_op(g, 0, 1, SIZE_B, 5, 1, 32'h000000a5);
    issue_q.push_back(g);
    g = empty_group();
    set_op(g, 0, 0, SIZE_W, 5, 0, '0);
    issue_q.push_back(g);
    settle();
    expect_true(ex2_stall_cycles > stalls_before, "partial overlap did not stall EX2");
  endtask

  task automatic case_same_bundle_merge();
    group_t g;
    $display("case: slot-0 store merged into slot-1 load");
    if (NUM_MEM < 2) return;
    settle();
    directed_ex2_stalls = 0;
    watch_no_stall = 1;
    g = empty_group();
    set_op(g, 0, 1, SIZE_H, 9, 2, 32'h0000beef);
    set_op(g, 1, 0, SIZE_W, 9, 0, '0);
    issue_q.push_back(g);
    g = empty_group();
    set_op(g, 0, 1, SIZE_B, 10, 3, 32'h0000007e);
    set_op(g, 1, 0, SIZE_H, 10, 2, '0);
    issue_q.push_back(g);
    run_cycles(6);
    watch_no_stall = 0;
    expect_true(directed_ex2_stalls == 0, "same-bundle merge stalled EX2");
    settle();
  endtask

  // The same merge while the shadow lane of slot 0 runs another slot, as in opportunistic mode
  task automatic case_merge_unshadowed_store();
    group_t g;
    $display("case: slot-0 store merged into slot-1 load with slot 0 unshadowed");
    if (NUM_MEM < 2) return;
    settle();
    shadow_port0_other = 1;
    g = empty_group();
    set_op(g, 0, 1, SIZE_B, 11, 1, 32'h000000c3);
    set_op(g, 1, 0, SIZE_W, 11, 0, '0);
    issue_q.push_back(g);
    run_cycles(6);
    settle();
    shadow_port0_other = 0;
  endtask

  task automatic case_two_stores_one_word();
    group_t g;
    $display("case: two stores of one bundle to one word");
    if (NUM_MEM < 2) return;
    g = empty_group();
    set_op(g, 0, 1, SIZE_W, 12, 0, 32'h11223344);
    set_op(g, 1, 1, SIZE_B, 12, 1, 32'h000000cc);
    issue_q.push_back(g);
    g = empty_group();
    set_op(g, 0, 0, SIZE_W, 12, 0, '0);
    issue_q.push_back(g);
    g = empty_group();
    set_op(g, 0, 1, SIZE_B, 13, 0, 32'h00000011);
    set_op(g, 1, 1, SIZE_H, 13, 0, 32'h00002222);
    issue_q.push_back(g);
    settle();
    g = empty_group();
    set_op(g, 0, 0, SIZE_W, 13, 0, '0);
    issue_q.push_back(g);
    settle();
    expect_true(arch_mem[12] == 32'h1122cc44, "slot 1 did not win byte 1");
    expect_true(arch_mem[13][15:0] == 16'h2222, "slot 1 did not win the half");
  endtask

  task automatic case_subword_rmw();
    group_t g;
    $display("case: sub-word stores drain as read-modify-writes");
    for (int i = 0; i < 24; i++) begin
      g = empty_group();
      set_op(g, 0, 1, (i % 2 == 1) ? SIZE_H : SIZE_B, 16 + (i % 8), (i % 2 == 1) ? 2 : i % 4,
             $urandom());
      if (NUM_MEM > 1) begin
        set_op(g, 1, 1, SIZE_B, 24 + (i % 8), (i + 1) % 4, $urandom());
      end
      issue_q.push_back(g);
    end
    settle();
    check_memory("sub-word stores");
  endtask

  // A byte store drains under a replay window held open, so a replay waiting for it goes on
  task automatic case_window_drain();
    group_t g;
    int waited;
    $display("case: byte store drains under a replay window held open");
    settle();
    hold_window = 1;
    g = empty_group();
    set_op(g, 0, 1, SIZE_B, 40, 1, 32'h0000005a);
    issue_q.push_back(g);
    waited = 0;
    while (!(sb_empty && issue_q.size() == 0 && !wb.valid && !ck.valid) && waited < 200) begin
      run_cycles(1);
      waited++;
    end
    expect_true(sb_empty, "byte store did not drain under an open replay window");
    if (waited > 16) begin
      $display("ERROR: byte store took %0d cycles to drain under an open replay window", waited);
      errors++;
    end
    hold_window = 0;
    settle();
    check_memory("store under an open replay window");
  endtask

  task automatic case_scrub_race();
    group_t g;
    int replays_before = ecc_replays;
    $display("case: correctable bank error, scrub racing a committed store");
    for (int gap = 0; gap < 10; gap++) begin
      for (int size = 0; size < 3; size++) begin
        int word = 32 + (gap % 8);
        settle();
        inject(word, (gap * 7 + size) % 39);
        g = empty_group();
        set_op(g, 0, 1, mem_size_e'(size), word, 0, 32'hc0de0000 + gap * 16 + size);
        issue_q.push_back(g);
        for (int i = 0; i < gap; i++) issue_q.push_back(empty_group());
        g = empty_group();
        set_op(g, 0, 0, SIZE_W, word, 0, '0);
        issue_q.push_back(g);
        settle();
      end
    end
    expect_true(ecc_replays > replays_before, "no load saw the injected error");
    check_memory("scrub race");
  endtask

  task automatic case_flush();
    group_t g;
    $display("case: flush removes uncommitted entries");
    for (int i = 0; i < 3; i++) begin
      g = empty_group();
      set_op(g, 0, 1, SIZE_W, 40 + i, 0, 32'hdead0000 + i);
      issue_q.push_back(g);
    end
    g = empty_group();
    set_op(g, 0, 1, SIZE_W, 44, 0, 32'hfeedface);
    g.trap      = 1;
    g.trap_port = 0;
    issue_q.push_back(g);
    for (int i = 0; i < 3; i++) begin
      g = empty_group();
      set_op(g, 0, 1, SIZE_B, 45 + i, 0, 32'h5a);
      issue_q.push_back(g);
    end
    while (!flush) run_cycles(1);
    run_cycles(1);
    expect_true(!sb_uncommitted, "uncommitted entry left after flush");
    issue_q.delete();
    settle();
    check_memory("flush");
  endtask

  task automatic case_full_buffer();
    group_t g;
    int full_before = sb_stall_cycles;
    $display("case: full store buffer");
    for (int i = 0; i < 40; i++) begin
      g = empty_group();
      set_op(g, 0, 1, SIZE_B, 8 * (i % 4), i % 4, $urandom());
      if (NUM_MEM > 1) set_op(g, 1, 1, SIZE_H, 8 * (i % 4) + 8, 0, $urandom());
      issue_q.push_back(g);
    end
    settle();
    expect_true(sb_stall_cycles > full_before, "buffer never reported full");
    check_memory("full buffer");
  endtask

  task automatic case_step_rule();
    group_t g;
    int low_before = step_low_in_wait;
    $display("case: load waits for a drain across a split");
    for (int i = 0; i < 4; i++) begin
      g = empty_group();
      set_op(g, 0, 1, SIZE_B, 20 + i, 2, 32'h00000077 + i);
      issue_q.push_back(g);
      g = empty_group();
      set_op(g, 0, 0, SIZE_W, 20 + i, 0, '0);
      issue_q.push_back(g);
      issue_q.push_back(second_group());
      settle();
    end
    expect_true(step_low_in_wait > low_before, "step never low while a load waited");
  endtask

  task automatic case_bank_conflict();
    group_t g;
    int before_stalls;
    $display("case: two loads of one bundle, other banks and the same bank");
    if (NUM_MEM < 2) return;
    settle();
    before_stalls = bank_wait_cycles;
    for (int i = 0; i < 8; i++) begin
      g = empty_group();
      set_op(g, 0, 0, SIZE_W, i, 0, '0);
      set_op(g, 1, 0, SIZE_W, (i + 1) % 8 + 8, 0, '0);
      issue_q.push_back(g);
    end
    settle();
    expect_true(bank_wait_cycles == before_stalls, "loads to two banks waited for a bank");
    for (int i = 0; i < 8; i++) begin
      g = empty_group();
      set_op(g, 0, 0, SIZE_W, i, 0, '0);
      set_op(g, 1, 0, SIZE_B, i + 8, 3, '0);
      issue_q.push_back(g);
    end
    settle();
    expect_true(bank_wait_cycles - before_stalls == 8, $sformatf(
                "%0d bank wait cycles for 8 bank conflicts", bank_wait_cycles - before_stalls));
  endtask

  task automatic case_drain_timing();
    group_t g;
    $display("case: a store drains on the fourth step after it left EX1");
    for (int split = 0; split < 3; split++) begin
      settle();
      probe_on    = 1;
      probe_bank  = 3;
      probe_leave = -1;
      probe_write = -1;
      g = empty_group();
      set_op(g, 0, 1, SIZE_W, 3, 0, 32'h600d0000 + split);
      issue_q.push_back(g);
      for (int i = 0; i < split; i++) issue_q.push_back(second_group());
      settle();
      probe_on = 0;
      expect_true(probe_write - probe_leave == 4 + split, $sformatf(
                  "drain %0d cycles after EX1 with %0d non-steps", probe_write - probe_leave, split
                  ));
    end
  endtask

  task automatic case_scrub_corrects();
    group_t g;
    logic [31:0] data;
    longint unsigned cw;
    $display("case: a correctable bank error is scrubbed");
    for (int i = 0; i < 8; i++) begin
      settle();
      inject(33 + i, 5 * i);
      g = empty_group();
      set_op(g, 0, 0, SIZE_W, 33 + i, 0, '0);
      if (NUM_MEM > 1) set_op(g, 1, 0, SIZE_H, 33 + ((i + 3) % 8), 2, '0);
      issue_q.push_back(g);
      settle();
      cw = peek_word(33 + i);
      expect_true(ref_decode(cw[38:0], 33 + i, data) == 0, $sformatf("word %0d not scrubbed", 33 + i
                  ));
    end
  endtask

  task automatic case_forward_error();
    group_t g;
    int before_errors = fwd_errors;
    $display("case: errors in store-buffer data and address words");
    for (int i = 0; i < 4; i++) begin
      settle();
      g = empty_group();
      set_op(g, 0, 1, SIZE_W, 2 + 8 * i, 0, 32'hab000000 + i);
      issue_q.push_back(g);
      g = empty_group();
      set_op(g, 0, 0, SIZE_W, 2 + 8 * i, 0, '0);
      issue_q.push_back(g);
      while (!(ex2.valid && ex2.grp.st[0])) run_cycles(1);
      run_cycles(1);
      #1;
      dut.u_store_buffer.data_q[dut.u_store_buffer.tail_o-1'b1][7*i] ^= 1'b1;
      settle();
    end
    for (int i = 0; i < 6; i++) begin
      settle();
      g = empty_group();
      set_op(g, 0, 1, SIZE_H, 4 + 8 * i, 2, 32'h00007100 + i);
      issue_q.push_back(g);
      g = empty_group();
      set_op(g, 0, 0, SIZE_H, 4 + 8 * i, 2, '0);
      issue_q.push_back(g);
      while (!(ex2.valid && ex2.grp.st[0])) run_cycles(1);
      run_cycles(1);
      #1;
      dut.u_store_buffer.meta_q[dut.u_store_buffer.tail_o-1'b1][i*5] ^= 1'b1;
      settle();
    end
    expect_true(fwd_errors > before_errors, "no forwarded entry error seen");
    check_memory("forwarded entry errors");
  endtask

  // Core reset in mid-traffic, then an access in the first cycle after it
  // Flip a bank bit of the shadow side's EX2 address of a load and expect the sides to differ
  task automatic case_shadow_address_flip();
    group_t g;
    cor_lsu_pkg::waddr_t flipped;
    int seen;
    int guard;
    $display("case: flip of the shadow EX2 load address");
    settle();
    seen = shadow_differences;
    shadow_fault = 1;
    g = empty_group();
    set_op(g, 0, 0, SIZE_W, 12, 0, '0);
    issue_q.push_back(g);
    guard = 0;
    while (!ex2_rsp[0].valid && guard < 100) begin
      run_cycles(1);
      guard++;
    end
    expect_true(ex2_rsp[0].valid, "load did not reach EX2");
    flipped = dut.u_shadow_load.ex2_waddr_q[0] ^ cor_lsu_pkg::waddr_t'(1);
    force dut.u_shadow_load.ex2_waddr_q[0] = flipped;
    #1;
    expect_true(ex2_shadow_rsp[0] != ex2_rsp[0], "flipped shadow address gave the same response");
    @(negedge clk);
    release dut.u_shadow_load.ex2_waddr_q[0];
    settle();
    shadow_fault = 0;
    expect_true(shadow_differences > seen, "flip of the shadow address was not seen");
  endtask

  task automatic case_mid_reset();
    group_t g;
    int bad = 0;
    $display("case: reset in mid-traffic");
    for (int round = 0; round < 4; round++) begin
      settle();
      history.delete();
      p_stall_ck = 20;
      p_div      = 20;
      for (int i = 0; i < 60 + 17 * round; i++) begin
        issue_q.push_back(random_group());
        while (issue_q.size() > 4) run_cycles(1);
      end
      quiet();
      #2;
      rst_n = 1'b0;
      tcm_init = 1'b0;
      issue_q.delete();
      pending.delete();
      rr.valid     = 0;
      ex1.valid    = 0;
      ex2.valid    = 0;
      ck.valid     = 0;
      wb.valid     = 0;
      ex1_new      = 0;
      mispredict_q = 0;
      div_stall_q  = 0;
      stall_ck_q   = 0;
      window_q     = 0;

      // Committed stores not yet drained are lost, each word holds one of its values
      for (int w = 0; w < WORDS; w++) begin
        logic [31:0] data;
        longint unsigned cw = peek_word(w);
        int status = ref_decode(cw[38:0], w, data);
        bit known = data == arch_mem[w];
        if (history.exists(w)) begin
          foreach (history[w][i]) known |= data == history[w][i];
        end
        if (status == 2 || !known) begin
          if (bad < 8) $display("ERROR: word %0d holds 0x%08x after reset", w, data);
          bad++;
        end
        arch_mem[w] = data;
      end
      errors += bad;
      history.delete();
      repeat (2) @(posedge clk);
      #2;
      rst_n = 1'b1;
      g = empty_group();
      set_op(g, 0, 0, SIZE_W, 6 + round, 0, '0);
      if (NUM_MEM > 1) set_op(g, 1, 1, SIZE_B, 7 + round, 1, 32'h000000e1);
      ex1.valid = 1;
      ex1.ecc = 0;
      ex1.grp = g;
      ex1_new = 1;
      last_progress = cycle;
      settle();
    end
    $display("  reset: %0d words checked four times, %0d bad", WORDS, bad);
    check_memory("after resets");
  endtask

  // Loads keep bank 0 busy in every cycle while DMA writes beats over the same words, so each
  // DMA word in bank 0 waits for its bank until it wins by age. CK holds now and then keep a
  // load in EX2 after its read while the write goes in.
  task automatic case_dma_age();
    group_t g;
    int waits_before;
    $display("case: loads keep bank 0 busy while DMA writes its words");
    settle();
    waits_before = bank_wait_cycles;
    dma_first    = 8 * WINDOW;
    dma_beats    = 4;
    dma_on       = 1;
    p_stall_ck   = 150;
    for (int i = 0; i < 600; i++) begin
      g = empty_group();
      set_op(g, 0, 0, SIZE_W, dma_first + 8 * (i % 8), 0, '0);
      if (NUM_MEM > 1) set_op(g, 1, 0, SIZE_W, dma_first + 8 * ((i + 3) % 8) + 1, 0, '0);
      issue_q.push_back(g);
      while (issue_q.size() > 8) run_cycles(1);
    end
    dma_on = 0;
    while (dma_busy) run_cycles(1);
    quiet();
    settle();
    $display("  %0d beats written, longest %0d cycles, %0d loads saw the old word, %0d the new",
             dma_written, dma_latency_max, dma_old_loads, dma_new_loads);
    expect_true(dma_written >= 20, $sformatf("only %0d DMA beats written", dma_written));
    expect_true(dma_latency_max <= 24, $sformatf("a DMA beat took %0d cycles", dma_latency_max));
    expect_true(bank_wait_cycles > waits_before, "no load waited for an aged DMA write");
    expect_true(dma_old_loads > 0, "no load of a word left EX2 while its DMA write waited");
    check_memory("DMA against loads");
  endtask

  task automatic random_phase(string label, int groups);
    $display("case: random traffic, %s, %0d groups", label, groups);
    for (int i = 0; i < groups; i++) begin
      issue_q.push_back(random_group());
      if ($urandom_range(99) < 20) issue_q.push_back(second_group());
      if ($urandom_range(99) < 10) issue_q.push_back(empty_group());
      while (issue_q.size() > 8) run_cycles(1);
      if (i % 1000 == 999) begin
        $display("  %0d groups, %0d loads checked, %0d stores committed, cycle %0d", i + 1,
                 loads_checked, stores_committed, cycle);
      end
    end
    settle();
    quiet();
    settle();
    check_memory(label);
  endtask

  // Main

  initial begin
    build_columns();
    rr.valid     = 0;
    ex1.valid    = 0;
    ex2.valid    = 0;
    ck.valid     = 0;
    wb.valid     = 0;
    ex1_new      = 0;
    mispredict_q = 0;
    div_stall_q  = 0;
    stall_ck_q   = 0;
    window_q     = 0;
    tcm_init     = 1'b1;

    $display("tb_lsu: NUM_MEM %0d, DTCM %0d bytes, %0d store-buffer entries", NUM_MEM, DTCM_BYTES,
             SB_ENTRIES);

    // Reset and zero the DTCM
    repeat (4) @(posedge clk);
    if (tb_lsu_macros("dtcm") != BANKS * ((BANK_WORDS + MACRO_WORDS - 1) / MACRO_WORDS)) begin
      $fatal(1, "FAIL: %0d DTCM macros registered", tb_lsu_macros("dtcm"));
    end
    #1 rst_n = 1'b1;
    while (init_busy) begin
      @(posedge clk);
      cycle++;
    end
    #1;
    for (int w = 0; w < WORDS; w++) arch_mem[w] = '0;
    check_memory("zeroing");

    // Load random contents through the hooks
    for (int w = 0; w < WORDS; w++) begin
      arch_mem[w] = $urandom();
      poke_word(w, 64'(ref_encode(arch_mem[w], w)));
    end
    last_progress = cycle;

    case_partial_overlap();
    case_same_bundle_merge();
    case_merge_unshadowed_store();
    case_two_stores_one_word();
    case_subword_rmw();
    case_scrub_race();
    case_flush();
    case_full_buffer();
    case_step_rule();
    case_drain_timing();
    case_bank_conflict();
    case_scrub_corrects();
    case_forward_error();
    case_shadow_address_flip();
    case_window_drain();
    case_mid_reset();
    case_dma_age();
    case_slow_device();
    case_slow_device_steps();
    check_memory("directed cases");

    random_phase("no faults", RANDOM_GROUPS / 2);
    p_stall_ck   = 50;
    p_div        = 50;
    p_mispredict = 30;
    p_mismatch   = 30;
    p_trap       = 10;
    p_inject     = 20;
    random_phase("stalls, kills, flushes and bank errors", RANDOM_GROUPS);
    p_stall_ck   = 50;
    p_div        = 50;
    p_mispredict = 30;
    p_mismatch   = 30;
    p_trap       = 10;
    p_inject     = 20;
    p_device     = 20;
    p_bus_wait   = 40;
    random_phase("device stores among DTCM stores", RANDOM_GROUPS / 2);
    expect_true(leaving.size() == 0 && device_writes > 0, $sformatf(
                "%0d committed stores never left, %0d device writes", leaving.size(), device_writes
                ));

    $display("summary: %0d cycles, %0d loads checked, %0d stores committed, %0d flushes,", cycle,
             loads_checked, stores_committed, flushes);
    $display("         %0d ECC replays, %0d injections, %0d EX2 stall cycles, %0d full cycles",
             ecc_replays, injections, ex2_stall_cycles, sb_stall_cycles);
    $display("         %0d forwarded entry errors, %0d device writes, %0d write errors",
             fwd_errors, device_writes, device_errors);
    if (errors != 0 || loads_checked == 0) begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
