// Memory protection unit testbench

module tb_mpu;
  import cor_pkg::*;
  import cor_sys_pkg::*;

  localparam int unsigned NUM_PORTS = 4;
  localparam int unsigned NUM_SLOTS = 8;
  localparam word_t BUNDLE_BYTES = word_t'(4 * NUM_SLOTS);
  localparam int unsigned RANDOM_CHECKS = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  int unsigned errors = 0;

  logic [CSR_W-1:0] raddr;
  logic hit;
  word_t rdata;
  csr_event_t event_in;
  priv_e priv;
  priv_e fetch_priv;
  word_t fetch_addr;
  logic fetch_deny;
  word_t [NUM_PORTS-1:0] data_addr;
  word_t [NUM_PORTS-1:0] data_base;
  word_t [NUM_PORTS-1:0] data_offset;
  logic [NUM_PORTS-1:0] data_store;
  logic [NUM_PORTS-1:0] data_deny;
  logic err;

  cor_mpu #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_SLOTS(NUM_SLOTS)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .raddr_i      (raddr),
      .hit_o        (hit),
      .rdata_o      (rdata),
      .event_i      (event_in),
      .priv_i       (priv),
      .fetch_priv_i (fetch_priv),
      .fetch_addr_i (fetch_addr),
      .fetch_deny_o (fetch_deny),
      .data_base_i  (data_base),
      .data_offset_i(data_offset),
      .data_store_i (data_store),
      .data_deny_o  (data_deny),
      .err_o        (err)
  );

  // Split each data address into a base and an offset, as the address add sees them, with
  // offsets that wrap past either end of the address space among them
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      data_addr[port] = data_base[port] + data_offset[port];
    end
  end

  task automatic set_data_addr(input int port, input word_t addr);
    word_t offset;
    unique case ($urandom_range(
        3
    ))
      0: offset = word_t'($signed(12'($urandom())));
      1: offset = $urandom();
      2: offset = -word_t'($urandom_range(16));
      default: offset = '0;
    endcase
    data_offset[port] = offset;
    data_base[port]   = addr - offset;
  endtask

  // Reference copy of the registers, as software wrote them
  word_t ref_base[NUM_REGIONS];
  word_t ref_limit[NUM_REGIONS];
  logic [7:0] ref_cfg[NUM_REGIONS];

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (errors < 20) begin
        $display("ERROR at %0t: %s", $time, what);
      end
    end
  endtask

  // Give the last word of a limit bundle
  function automatic word_t ref_last(int r);
    return ref_limit[r] | (BUNDLE_BYTES - 4);
  endfunction

  // Decide an access from the reference registers, which hold whole bundles
  function automatic bit ref_deny(word_t addr, int access, priv_e level);
    for (int r = 0; r < NUM_REGIONS; r++) begin
      if (addr / BUNDLE_BYTES >= ref_base[r] / BUNDLE_BYTES
          && addr / BUNDLE_BYTES <= ref_limit[r] / BUNDLE_BYTES) begin
        bit allowed;
        allowed = ref_cfg[r][access==0?2 : access==1?0 : 1];
        if (level == PRIV_U) begin
          return !(ref_cfg[r][3] && allowed);
        end
        return ref_cfg[r][7] && !allowed;
      end
    end
    return level == PRIV_U;
  endfunction

  // Present one CSR write as the registered commit event, with its target decoded as the system
  // block decodes it, and keep the reference in step. The fetch check sees the write in the
  // cycle of the event and the data checks one cycle later.
  task automatic csr_write(input logic [CSR_W-1:0] addr, input word_t value);
    @(negedge clk);
    event_in = '0;
    event_in.we = 1'b1;
    event_in.addr = addr;
    event_in.data = value;
    if (addr >= 12'h7d0 && addr <= 12'h7d7) event_in.base_we[addr-12'h7d0] = 1'b1;
    if (addr >= 12'h7d8 && addr <= 12'h7df) event_in.limit_we[addr-12'h7d8] = 1'b1;
    if (addr == 12'h7e0 || addr == 12'h7e1) event_in.perm_we[addr-12'h7e0] = 1'b1;
    if (addr >= 12'h7d0 && addr <= 12'h7d7 && !ref_cfg[addr-12'h7d0][7]) begin
      ref_base[addr-12'h7d0] = value & ~(BUNDLE_BYTES - 1);
    end else if (addr >= 12'h7d8 && addr <= 12'h7df && !ref_cfg[addr-12'h7d8][7]) begin
      ref_limit[addr-12'h7d8] = value & ~(BUNDLE_BYTES - 1);
    end else if (addr == 12'h7e0 || addr == 12'h7e1) begin
      for (int k = 0; k < 4; k++) begin
        if (!ref_cfg[4*(addr-12'h7e0)+k][7]) begin
          ref_cfg[4*(addr-12'h7e0)+k] = value[8*k+:8] & 8'h8f;
        end
      end
    end
    fetch_addr = pick_addr();
    fetch_priv = priv;
    #1;
    check(fetch_deny == ref_deny(fetch_addr, 0, priv), $sformatf(
          "fetch %h in the cycle of a write to %h, deny %0b", fetch_addr, addr, fetch_deny));
    @(negedge clk);
    event_in = '0;
  endtask

  task automatic csr_read(input logic [CSR_W-1:0] addr, output word_t value, output bit known);
    raddr = addr;
    #1;
    value = rdata;
    known = hit;
  endtask

  // Compare every port with the reference for one address set
  task automatic compare(input string what);
    #1;
    check(fetch_deny == ref_deny(fetch_addr, 0, priv), $sformatf(
          "%s: fetch %h priv %0d deny %0b", what, fetch_addr, priv, fetch_deny));
    for (int port = 0; port < NUM_PORTS; port++) begin
      check(data_deny[port] == ref_deny(data_addr[port], data_store[port] ? 2 : 1, priv), $sformatf(
            "%s: port %0d %s %h priv %0d deny %0b",
            what,
            port,
            data_store[port] ? "store" : "load",
            data_addr[port],
            priv,
            data_deny[port]
            ));
    end
  endtask

  // Pick an address near a region edge, or anywhere
  function automatic word_t pick_addr();
    int r;
    r = $urandom_range(NUM_REGIONS - 1);
    unique case ($urandom_range(
        4
    ))
      0: return ref_base[r] + word_t'($urandom_range(BUNDLE_BYTES - 1));
      1: return ref_base[r] - word_t'($urandom_range(4) + 1);
      2: return ref_limit[r] + word_t'($urandom_range(BUNDLE_BYTES - 1));
      3: return ref_last(r) + word_t'($urandom_range(4) + 4);
      default: return $urandom();
    endcase
  endfunction

  task automatic randomize_ports();
    priv = priv_e'($urandom_range(1));
    fetch_priv = priv;
    fetch_addr = pick_addr();
    for (int port = 0; port < NUM_PORTS; port++) begin
      set_data_addr(port, pick_addr());
      data_store[port] = $urandom_range(1);
    end
  endtask

  word_t value;
  bit known;

  initial begin
    raddr = '0;
    event_in = '0;
    priv = PRIV_M;
    fetch_priv = PRIV_M;
    fetch_addr = '0;
    data_base = '0;
    data_offset = '0;
    data_store = '0;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      ref_base[r]  = '0;
      ref_limit[r] = '0;
      ref_cfg[r]   = '0;
    end
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;

    $display("MPU: reset state and the CSR map");
    for (int a = 12'h7c8; a < 12'h7e8; a++) begin
      csr_read(12'(a), value, known);
      check(known == (a >= 12'h7d0 && a <= 12'h7e1), $sformatf("CSR %h hit %0b", a, known));
      if (known) begin
        check(value == '0, $sformatf("CSR %h resets to %h", a, value));
      end
    end
    for (int trial = 0; trial < 200; trial++) begin
      randomize_ports();
      compare("reset");
    end

    $display("MPU: field layout");
    csr_write(12'h7d3, 32'h1234_5677);
    csr_write(12'h7db, 32'h1234_9ffe);
    csr_write(12'h7e0, 32'hff8f_0f7f);
    csr_read(12'h7d3, value, known);
    check(value == 32'h1234_5660, $sformatf("mpubase3 reads %h", value));
    csr_read(12'h7db, value, known);
    check(value == 32'h1234_9fe0, $sformatf("mpulimit3 reads %h", value));
    csr_write(12'h7dc, 32'h1234_9f00);
    csr_read(12'h7dc, value, known);
    check(value == 32'h1234_9f00, $sformatf("mpulimit4 reads %h", value));
    csr_read(12'h7e0, value, known);
    check(value == 32'h8f8f_0f0f, $sformatf("mpucfg0 reads %h", value));

    $display("MPU: random regions, addresses and levels");
    for (int round = 0; round < RANDOM_CHECKS / 100; round++) begin
      logic [CSR_W-1:0] addr;
      word_t data;
      unique case ($urandom_range(
          2
      ))
        0: addr = 12'h7d0 + 12'($urandom_range(7));
        1: addr = 12'h7d8 + 12'($urandom_range(7));
        default: addr = 12'h7e0 + 12'($urandom_range(1));
      endcase
      data = $urandom();
      if (addr >= 12'h7e0) begin
        // Lock a region only rarely, so most of the run keeps changing
        for (int k = 0; k < 4; k++) begin
          if ($urandom_range(99) > 2) begin
            data[8*k+7] = 1'b0;
          end
        end
      end else if ($urandom_range(1) == 1) begin
        data = (addr >= 12'h7d8) ? ref_base[addr-12'h7d8] + word_t'($urandom_range(4096)) :
            ref_limit[addr-12'h7d0] - word_t'($urandom_range(4096));
      end
      csr_write(addr, data);
      for (int trial = 0; trial < 100; trial++) begin
        randomize_ports();
        compare("random");
      end
    end
    for (int r = 0; r < NUM_REGIONS; r++) begin
      csr_read(12'h7d0 + 12'(r), value, known);
      check(value == ref_base[r], $sformatf("mpubase%0d %h expected %h", r, value, ref_base[r]));
      csr_read(12'h7d8 + 12'(r), value, known);
      check(value == ref_limit[r], $sformatf("mpulimit%0d %h expected %h", r, value, ref_limit[r]));
    end

    $display("MPU: a locked region denies machine mode and keeps its fields");
    rst_n = 1'b0;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      ref_base[r]  = '0;
      ref_limit[r] = '0;
      ref_cfg[r]   = '0;
    end
    @(posedge clk);
    #1 rst_n = 1'b1;
    csr_write(12'h7d1, 32'h0010_0000);
    csr_write(12'h7d9, 32'h0010_0ffc);
    csr_write(12'h7e0, 32'h0000_8100);
    csr_write(12'h7d1, 32'h0000_0000);
    csr_write(12'h7e0, 32'h0000_0f0f);
    csr_read(12'h7d1, value, known);
    check(value == 32'h0010_0000, "locked base changed");
    csr_read(12'h7e0, value, known);
    check(value == 32'h0000_810f, $sformatf("locked fields changed, mpucfg0 reads %h", value));
    priv = PRIV_M;
    set_data_addr(0, 32'h0010_0800);
    data_store[0] = 1'b1;
    set_data_addr(1, 32'h0010_0800);
    data_store[1] = 1'b0;
    #1;
    check(data_deny[0] && !data_deny[1], "locked read-only region in machine mode");
    rst_n = 1'b0;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      ref_base[r]  = '0;
      ref_limit[r] = '0;
      ref_cfg[r]   = '0;
    end
    @(posedge clk);
    #1 rst_n = 1'b1;
    csr_read(12'h7e0, value, known);
    check(value == '0, "the core reset clears a lock");

    $display("MPU: a flip in one copy of the regions");
    csr_write(12'h7d0, 32'h0000_0000);
    csr_write(12'h7d8, 32'h0001_fffc);
    csr_write(12'h7e0, 32'h0000_008d);
    ref_cfg[0]   = 8'h8d;
    ref_limit[0] = 32'h0001_ffe0;
    for (int trial = 0; trial < 100; trial++) begin
      logic [$bits(u_dut.region_q)-1:0] flipped;
      int copy;
      copy = $urandom_range(2);
      @(negedge clk);
      flipped = u_dut.u_regions.copy_q[copy];
      flipped[$urandom_range($bits(u_dut.region_q)-1)] ^= 1'b1;
      case (copy)
        0: force u_dut.u_regions.copy_q[0] = flipped;
        1: force u_dut.u_regions.copy_q[1] = flipped;
        default: force u_dut.u_regions.copy_q[2] = flipped;
      endcase
      randomize_ports();
      compare("flip");
      check(err, "a flipped copy is not flagged");
      @(posedge clk);
      release u_dut.u_regions.copy_q[0];
      release u_dut.u_regions.copy_q[1];
      release u_dut.u_regions.copy_q[2];
    end

    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "memory protection unit test failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
