// I-cache line refill

module cor_icache_refill
  import cor_pkg::*;
  import cor_fe_pkg::*;
  import cor_bus_pkg::*;
(
    input logic clk_i,
    // Assertions use the reset in their disable clause, which the linter counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Miss to refill and invalidation
    input  logic     start_i,
    input  ic_line_t start_line_i,
    input  logic     start_way_i,
    input  logic     go_i,
    input  logic     drop_i,
    input  logic     flush_i,
    output logic     busy_o,
    output ic_line_t line_o,
    output logic     way_o,

    // Entry writes into the chosen way
    output logic      write_o,
    output logic      write_half_o,
    output ic_entry_t write_entry_o,

    // End of the refill
    output logic done_o,
    output logic done_keep_o,
    output logic done_fault_o,

    // Refill port of the AXI master
    output logic                   rf_valid_o,
    output word_t                  rf_addr_o,
    input  logic                   rf_ready_i,
    input  logic                   rf_beat_i,
    input  logic  [AXI_DATA_W-1:0] rf_data_i,
    input  logic                   rf_last_i,
    input  logic                   rf_err_i
);

  `include "cor_assert.svh"

  localparam int unsigned HALF_WORDS = IC_ENTRY_WORDS / 2;

  typedef enum logic [2:0] {
    RF_IDLE,
    RF_WAIT,
    RF_ADDRESS,
    RF_BEATS,
    RF_FINISH
  } rf_state_e;

  // Every field is triplicated, because a flip in the line, way or beat count would store one
  // line's words under another line's tag with good parity.
  typedef struct packed {
    rf_state_e  state;
    ic_line_t   line;
    logic       way;
    logic [1:0] beats;
    logic       write;
    logic       half;
    logic       err;
    logic       cancel;
  } rf_ctrl_t;

  rf_ctrl_t ctrl;
  rf_ctrl_t ctrl_d;
  logic [HALF_WORDS-1:0] beat_parity;

  // Beats waiting to be written, parity taken at the bus so a flip here is caught later
  logic [1:0][HALF_WORDS-1:0] buffer_parity_q;
  logic [1:0][AXI_DATA_W-1:0] buffer_data_q;

  cor_tmr_hold #(
      .WIDTH($bits(rf_ctrl_t)),
      .RESET('0)
  ) u_ctrl (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (ctrl_d),
      .q_o   (ctrl)
  );

  // Step through the wait, address, beats and the last write
  // The request waits until every group ahead of the miss has left EX2, so that the refill starts
  // at the same point of the bundle stream in every checking mode. A redirect or a flush in that
  // wait drops the miss before anything reaches the bus.
  // A burst that ends early counts as an error, so a short line is never kept.
  always_comb begin
    ctrl_d = ctrl;
    ctrl_d.write = 1'b0;
    if (flush_i) begin
      ctrl_d.cancel = 1'b1;
    end

    unique case (ctrl.state)
      RF_IDLE: begin
        if (start_i) begin
          ctrl_d.state  = go_i ? RF_ADDRESS : RF_WAIT;
          ctrl_d.line   = start_line_i;
          ctrl_d.way    = start_way_i;
          ctrl_d.beats  = '0;
          ctrl_d.err    = 1'b0;
          ctrl_d.cancel = 1'b0;
        end
      end
      RF_WAIT: begin
        if (drop_i || flush_i) begin
          ctrl_d.state = RF_IDLE;
        end else if (go_i) begin
          ctrl_d.state = RF_ADDRESS;
        end
      end
      RF_ADDRESS: begin
        if (rf_ready_i) begin
          ctrl_d.state = RF_BEATS;
        end
      end
      RF_BEATS: begin
        if (rf_beat_i) begin
          ctrl_d.beats = ctrl.beats + 2'd1;
          ctrl_d.err   = ctrl.err || rf_err_i || (rf_last_i && ctrl.beats != 2'd3);
          ctrl_d.write = ctrl.beats[0];
          ctrl_d.half  = ctrl.beats[1];
          if (rf_last_i) begin
            ctrl_d.state = RF_FINISH;
          end
        end
      end
      default: begin
        ctrl_d.state = RF_IDLE;
      end
    endcase
  end

  // Capture each beat in its half of the entry
  always_comb begin
    for (int unsigned word = 0; word < HALF_WORDS; word++) begin
      beat_parity[word] = ^rf_data_i[XLEN*word+:XLEN];
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctrl.state == RF_BEATS && rf_beat_i) begin
      buffer_data_q[ctrl.beats[0]]   <= rf_data_i;
      buffer_parity_q[ctrl.beats[0]] <= beat_parity;
    end
  end

  // Drive the request and the writes from the voted state
  assign busy_o = ctrl.state != RF_IDLE;
  assign line_o = ctrl.line;
  assign way_o = ctrl.way;

  assign rf_valid_o = ctrl.state == RF_ADDRESS;
  assign rf_addr_o = {ctrl.line, {IC_LINE_SHIFT{1'b0}}};

  assign write_o = ctrl.write;
  assign write_half_o = ctrl.half;
  assign write_entry_o.words = buffer_data_q;
  assign write_entry_o.parity = buffer_parity_q;

  assign done_o = ctrl.state == RF_FINISH;
  assign done_keep_o = done_o && !ctrl.err && !ctrl.cancel && !flush_i;
  assign done_fault_o = done_o && ctrl.err && !ctrl.cancel && !flush_i;

  `COR_ASSERT(request_held, rf_valid_o && !rf_ready_i |=> rf_valid_o && $stable(rf_addr_o))
  `COR_ASSERT(beat_expected, rf_beat_i |-> ctrl.state == RF_BEATS)
  `COR_ASSERT(four_beats_at_most, rf_beat_i && !rf_last_i |-> ctrl.beats != 2'd3)
  `COR_ASSERT(start_when_idle, start_i |-> ctrl.state == RF_IDLE)
  `COR_ASSERT(no_miss_with_redirect, start_i |-> !drop_i)
  `COR_ASSERT(kept_line_complete, done_keep_o |-> ctrl.beats == 2'd0 && write_o)
  `COR_ASSERT_KNOWN(control_known, {busy_o, rf_valid_o, write_o, done_o})

endmodule
