// Interrupt controller unit testbench

module tb_irq;
  import cor_pkg::*;
  import cor_sys_pkg::*;

  localparam int unsigned RANDOM_CYCLES = 40000;
  localparam int unsigned EXPECTED_LATENCY = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  int unsigned errors = 0;
  int unsigned takes = 0;
  int unsigned requests = 0;

  logic [NUM_IRQS-1:0] irq;
  reg_req_t reg_req;
  reg_rsp_t reg_rsp;
  prio_t level;
  logic take;
  irq_id_t take_source;
  logic bus_err;
  logic req_valid;
  irq_id_t req_source;
  prio_t req_prio;
  logic err;

  cor_irq u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .irq_i        (irq),
      .reg_req_i    (reg_req),
      .reg_rsp_o    (reg_rsp),
      .level_i      (level),
      .take_i       (take),
      .take_source_i(take_source),
      .bus_err_i    (bus_err),
      .req_valid_o  (req_valid),
      .req_source_o (req_source),
      .req_prio_o   (req_prio),
      .err_o        (err)
  );

  // Reference state, written from the register map
  logic [NUM_IRQS-1:0] ref_enable, ref_edge, ref_edge_pending, ref_sample;
  logic ref_bus_err;
  prio_t [NUM_IRQS-1:0] ref_prio;
  irq_cand_t ref_group, ref_winner, ref_result;
  logic check_on = 1'b0;

  function automatic irq_cand_t ref_select();
    irq_cand_t best;
    best = '0;
    for (int i = 0; i < NUM_IRQS; i++) begin
      logic pending;
      pending = ref_edge[i] ? ref_edge_pending[i] : ref_sample[i];
      if (i == NUM_IRQS - 1 && ref_bus_err) pending = 1'b1;
      if (ref_enable[i] && pending && ref_prio[i] != 0 && (!best.valid || ref_prio[i] > best.prio))
      begin
        best = '{valid: 1'b1, prio: ref_prio[i], source: irq_id_t'(i)};
      end
    end
    return best;
  endfunction

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (errors < 20) begin
        $display("ERROR at %0t: %s", $time, what);
      end
    end
  endtask

  // Register access, one cycle each, as the configuration slave drives it
  task automatic reg_write(input logic [11:0] addr, input word_t data, input logic [3:0] strb);
    @(negedge clk);
    reg_req = '{
        sel: 1'b1,
        write: 1'b1,
        commit: 1'b1,
        addr: addr,
        waddr: addr,
        wdata: data,
        strb: strb
    };
    #1;
    check(!reg_rsp.err, $sformatf("write to %h answered an error", addr));
    @(negedge clk);
    reg_req = '0;
  endtask

  task automatic reg_read(input logic [11:0] addr, output word_t data, output bit error);
    @(negedge clk);
    reg_req = '{
        sel: 1'b1,
        write: 1'b0,
        commit: 1'b0,
        addr: addr,
        waddr: '0,
        wdata: '0,
        strb: '0
    };
    #1;
    data  = reg_rsp.rdata;
    error = reg_rsp.err;
    @(negedge clk);
    reg_req = '0;
  endtask

  // Mirror register writes into the reference at the edge that applies them
  always @(posedge clk) begin
    if (reg_req.commit) begin
      word_t mask;
      int unsigned index;
      mask = '0;
      for (int b = 0; b < 4; b++) begin
        mask[8*b+:8] = {8{reg_req.strb[b]}};
      end
      index = reg_req.addr[2];
      unique casez (reg_req.addr[7:0])
        8'b0000_0?00: begin
          ref_enable[32*index+:32] <= (ref_enable[32*index+:32] & ~mask) | (reg_req.wdata & mask);
        end
        8'b0001_0?00: begin
          ref_edge[32*index+:32] <= (ref_edge[32*index+:32] & ~mask) | (reg_req.wdata & mask);
        end
        8'b001?_??00: begin
          for (int k = 0; k < 8; k++) begin
            if (mask[4*k]) begin
              ref_prio[8*reg_req.addr[4:2]+k] <= reg_req.wdata[4*k+:4];
            end
          end
        end
        default: ;
      endcase
    end
  end

  // Advance the reference pending state and the three select steps
  always @(posedge clk) begin
    if (!rst_n) begin
      ref_sample <= '0;
      ref_edge_pending <= '0;
      ref_bus_err <= 1'b0;
      ref_group <= '0;
      ref_winner <= '0;
      ref_result <= '0;
    end else begin
      logic [NUM_IRQS-1:0] clear;
      clear = '0;
      if (reg_req.commit && reg_req.addr[7:3] == 5'b00001) begin
        for (int b = 0; b < 4; b++) begin
          if (reg_req.strb[b]) begin
            clear[32*reg_req.addr[2]+8*b+:8] = reg_req.wdata[8*b+:8];
          end
        end
      end
      ref_bus_err <= (ref_bus_err && !clear[NUM_IRQS-1]) || bus_err;
      if (take) begin
        clear[take_source] = 1'b1;
      end
      ref_edge_pending <= ref_edge & ((ref_edge_pending & ~clear) | (irq & ~ref_sample));
      ref_sample <= irq;
      if (take) begin
        ref_group  <= '0;
        ref_winner <= '0;
        ref_result <= '0;
      end else begin
        ref_group  <= ref_select();
        ref_winner <= ref_group;
        ref_result <= (ref_winner.valid && ref_winner.prio > level) ? ref_winner : '0;
      end
    end
  end

  // Compare the request with the reference every cycle
  always @(negedge clk) begin
    if (rst_n && check_on) begin
      check(req_valid == ref_result.valid, $sformatf(
            "request %0b expected %0b", req_valid, ref_result.valid));
      if (req_valid && ref_result.valid) begin
        check(req_source == ref_result.source && req_prio == ref_result.prio, $sformatf(
              "winner %0d prio %0d expected %0d prio %0d",
              req_source,
              req_prio,
              ref_result.source,
              ref_result.prio
              ));
      end
      check(!err, "copies disagree without a flip");
    end
  end

  // Count cycles from a level input to the request
  task automatic measure_latency(input int source, output int cycles);
    cycles = 0;
    @(negedge clk);
    irq[source] = 1'b1;
    do begin
      @(negedge clk);
      cycles++;
    end while (!req_valid && cycles < 20);
  endtask

  task automatic flip_cfg_copy(input int copy, input int unsigned position);
    logic [$bits(irq_cfg_t)-1:0] flipped;
    flipped = u_dut.u_cfg.copy_q[copy];
    flipped[position] = !flipped[position];
    case (copy)
      0: force u_dut.u_cfg.copy_q[0] = flipped;
      1: force u_dut.u_cfg.copy_q[1] = flipped;
      default: force u_dut.u_cfg.copy_q[2] = flipped;
    endcase
    @(posedge clk);
    case (copy)
      0: release u_dut.u_cfg.copy_q[0];
      1: release u_dut.u_cfg.copy_q[1];
      default: release u_dut.u_cfg.copy_q[2];
    endcase
  endtask

  word_t data;
  bit error;
  int cycles;

  initial begin
    irq = '0;
    reg_req = '0;
    level = '0;
    take = 1'b0;
    take_source = '0;
    bus_err = 1'b0;
    ref_enable = '0;
    ref_edge = '0;
    ref_prio = '0;
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;

    $display("IRQ: reset values and register map");
    for (int a = 'h800; a < 'h840; a += 4) begin
      reg_read(12'(a), data, error);
      if (a inside {['h818 : 'h81c]}) begin
        check(error, $sformatf("offset %h must be unmapped", a));
      end else begin
        check(!error && data == '0, $sformatf("offset %h reset value %h", a, data));
      end
    end
    reg_read(12'h840, data, error);
    check(error, "offset 840 must be unmapped");
    reg_read(12'h902, data, error);
    check(error, "offset 902 must be unmapped");
    reg_write(12'h804, 32'hffff_ffff, 4'b0101);
    reg_read(12'h804, data, error);
    check(data == 32'h00ff_00ff, $sformatf("strobed enable write reads %h", data));
    reg_write(12'h804, 32'h0, 4'hf);
    reg_write(12'h83c, 32'h8765_4321, 4'hf);
    reg_read(12'h83c, data, error);
    check(data == 32'h8765_4321, "priority register");
    check(u_dut.cfg_q.prio[63] == 4'h8 && u_dut.cfg_q.prio[56] == 4'h1, "priority field order");
    check_on = 1'b1;

    $display("IRQ: latency of a level source");
    reg_write(12'h820, 32'h0000_0005, 4'hf);
    reg_write(12'h800, 32'h0000_0001, 4'hf);
    measure_latency(0, cycles);
    $display("IRQ: request %0d cycles after the input rises", cycles);
    check(cycles == EXPECTED_LATENCY, $sformatf("latency %0d expected %0d", cycles, EXPECTED_LATENCY
          ));
    reg_read(12'h808, data, error);
    check(data == 32'h1, "level source reads pending");

    $display("IRQ: priority, ties and level");
    reg_write(12'h800, 32'h0000_0007, 4'hf);
    reg_write(12'h820, 32'h0000_0555, 4'hf);
    irq[2:0] = 3'b110;
    repeat (6) @(negedge clk);
    check(req_valid && req_source == 1, "tie goes to the lowest source");
    reg_write(12'h820, 32'h0000_0955, 4'hf);
    repeat (4) @(negedge clk);
    check(req_valid && req_source == 2 && req_prio == 9, "higher priority wins");
    level = 4'd9;
    repeat (2) @(negedge clk);
    check(!req_valid, "no request at or below the level");
    level = 4'd8;
    repeat (2) @(negedge clk);
    check(req_valid && req_source == 2, "request above the level");
    reg_write(12'h820, 32'h0000_0055, 4'hf);
    reg_write(12'h800, 32'h0000_0004, 4'hf);
    level = 4'd0;
    repeat (4) @(negedge clk);
    check(!req_valid, "priority 0 is never requested");
    irq = '0;

    $display("IRQ: edge sources, clear by write and by entry");
    reg_write(12'h814, 32'h8000_0000, 4'hf);
    reg_write(12'h804, 32'h8000_0000, 4'hf);
    reg_write(12'h83c, 32'h3000_0000, 4'hf);
    @(negedge clk);
    irq[63] = 1'b1;
    @(negedge clk);
    irq[63] = 1'b0;
    repeat (5) @(negedge clk);
    check(req_valid && req_source == 63, "edge source pending after the pulse");
    reg_read(12'h80c, data, error);
    check(data == 32'h8000_0000, "edge pending bit");
    reg_write(12'h80c, 32'h8000_0000, 4'h7);
    reg_read(12'h80c, data, error);
    check(data == 32'h8000_0000, "clear without the strobe keeps the bit");
    reg_write(12'h80c, 32'h8000_0000, 4'h8);
    reg_read(12'h80c, data, error);
    check(data == '0, "write of one clears the edge bit");
    irq[63] = 1'b1;
    repeat (5) @(negedge clk);
    check(req_valid, "edge pending again");
    take = 1'b1;
    take_source = req_source;
    @(negedge clk);
    take = 1'b0;
    check(!req_valid, "no request right after an entry");
    repeat (5) @(negedge clk);
    check(!req_valid, "entry clears the edge bit while the input stays high");
    irq[63] = 1'b0;

    $display("IRQ: bus-error flag on source 63");
    @(negedge clk);
    bus_err = 1'b1;
    @(negedge clk);
    bus_err = 1'b0;
    repeat (4) @(negedge clk);
    check(req_valid && req_source == 63, "bus error not requested on source 63");
    reg_read(12'h80c, data, error);
    check(data == 32'h8000_0000, "bus-error flag does not read in IRQ_PENDING1");
    take = 1'b1;
    take_source = req_source;
    @(negedge clk);
    take = 1'b0;
    repeat (5) @(negedge clk);
    check(req_valid && req_source == 63, "an entry cleared the bus-error flag");
    reg_write(12'h814, 32'h0, 4'hf);
    repeat (4) @(negedge clk);
    check(req_valid && req_source == 63, "the flag depends on the trigger type");
    fork
      reg_write(12'h80c, 32'h8000_0000, 4'h8);
      begin
        @(negedge clk);
        bus_err = 1'b1;
        @(negedge clk);
        bus_err = 1'b0;
      end
    join
    reg_read(12'h80c, data, error);
    check(data == 32'h8000_0000, "a bus error in the cycle of the clear was lost");
    reg_write(12'h80c, 32'h8000_0000, 4'h8);
    reg_read(12'h80c, data, error);
    check(data == '0, "write of one does not clear the bus-error flag");
    repeat (4) @(negedge clk);
    check(!req_valid, "request after the bus-error flag was cleared");
    reg_write(12'h814, 32'h8000_0000, 4'hf);

    $display("IRQ: a flip in one register copy or one select copy");
    check_on = 1'b0;
    for (int trial = 0; trial < 100; trial++) begin
      irq_cfg_t saved;
      @(negedge clk);
      saved = u_dut.cfg_q;
      fork
        flip_cfg_copy($urandom_range(2), $urandom_range($bits(irq_cfg_t) - 1));
      join_none
      #1;
      check(u_dut.cfg_q == saved, "a flipped register copy reached the vote");
      check(err, "a flipped register copy is not flagged");
      @(negedge clk);
      check(u_dut.cfg_q == saved && !err, "a flipped register copy is not scrubbed");
    end
    irq[0] = 1'b1;
    reg_write(12'h800, 32'h0000_0001, 4'hf);
    repeat (5) @(negedge clk);
    check(req_valid, "request before the select flip");
    force u_dut.result_q[1].source = 6'd17;
    #1;
    check(!req_valid && err, "select copies that disagree must hold the request back");
    @(negedge clk);
    release u_dut.result_q[1].source;
    @(negedge clk);
    check(req_valid && !err, "the request returns once the copies agree");
    check_on = 1'b1;
    irq = '0;

    $display("IRQ: random sources, registers, level and entries");
    for (int cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      @(negedge clk);
      take = 1'b0;
      for (int i = 0; i < NUM_IRQS; i++) begin
        if ($urandom_range(99) < 3) begin
          irq[i] = !irq[i];
        end
      end
      if ($urandom_range(99) < 2) begin
        level = prio_t'($urandom_range(15));
      end
      bus_err = $urandom_range(199) == 0;
      if (req_valid) begin
        requests++;
        if ($urandom_range(99) < 30) begin
          take = 1'b1;
          take_source = req_source;
          takes++;
        end
      end
      if ($urandom_range(99) < 5) begin
        logic [11:0] addr;
        int unsigned pick;
        pick = $urandom_range(13);
        addr = (pick < 6) ? 12'(12'h800 + 4 * pick) : 12'(12'h820 + 4 * (pick - 6));
        reg_req = '{
            sel: 1'b1,
            write: 1'b1,
            commit: 1'b1,
            addr: addr,
            waddr: addr,
            wdata: $urandom(),
            strb: 4'($urandom())
        };
      end else begin
        reg_req = '0;
      end
    end
    @(negedge clk);
    reg_req = '0;
    take = 1'b0;
    bus_err = 1'b0;
    $display("IRQ: %0d request cycles, %0d entries", requests, takes);
    check(takes > 100, "too few entries in the random phase");

    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "interrupt unit test failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
