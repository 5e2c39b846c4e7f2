// Stuck result bit of one divider engine

// The divider is being reworked, so its engine result is named here and nowhere else
`define TB_DIV_ENGINE_RESULT(LANE, ENGINE) \
  cor_execute.g_lane[LANE].u_lane.gen_div.u_div.gen_engine[ENGINE].u_engine.result_o

// The lanes with a divider come from the execute block's own mask, so that a build with a
// different mask still elaborates
module tb_div_stuck
  import cor_pkg::*;
#(
    parameter int unsigned          NUM_LANES = 8,
    parameter logic [NUM_LANES-1:0] MAC_LANES = '1
) ();

  localparam int unsigned ENGINES = 2;

  // Read the fault from the plusargs before any process starts, no fault by default
  function automatic int plusarg_int(string name, int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  function automatic bit divider_lane(int lane);
    return MAC_LANES[lane];
  endfunction

  int   stuck_lane = plusarg_int("div_stuck_lane", -1);
  int   stuck_engine = plusarg_int("div_stuck_engine", 0);
  int   stuck_bit = plusarg_int("div_stuck_bit", 0);
  logic stuck_value = plusarg_int("div_stuck_value", 1) != 0;

  initial begin
    if (stuck_lane >= 0) begin
      if (stuck_lane >= int'(NUM_LANES) || !divider_lane(stuck_lane) || stuck_engine < 0
          || stuck_engine >= int'(ENGINES) || stuck_bit < 0 || stuck_bit >= int'(XLEN)) begin
        $error("tb_div_stuck: no engine %0d bit %0d on lane %0d in this build", stuck_engine,
               stuck_bit, stuck_lane);
      end else begin
        $display("tb_div_stuck: lane %0d divider engine %0d result bit %0d stuck at %0d", stuck_lane,
                 stuck_engine, stuck_bit, stuck_value);
      end
    end
  end

  // Hold the engine's result bit for the whole run
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    if (MAC_LANES[lane]) begin : g_divider
      for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
        for (genvar b = 0; b < XLEN; b++) begin : g_bit
          initial begin
            if (stuck_lane == lane && stuck_engine == engine && stuck_bit == b) begin
              force `TB_DIV_ENGINE_RESULT(lane, engine)[b] = stuck_value;
            end
          end
        end
      end
    end
  end

endmodule

`undef TB_DIV_ENGINE_RESULT

bind cor_execute tb_div_stuck #(
    .NUM_LANES(NUM_LANES),
    .MAC_LANES(MAC_LANES)
) u_div_stuck ();
