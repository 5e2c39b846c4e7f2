// SRAM macro models for gate-level runs

// Macro of a TCM, which knows its memory, column and row from its instance name
module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  localparam int unsigned WORDS = 2048;

  logic [38:0] mem[WORDS];
  logic [31:0] expected[WORDS];
  string tag;
  int column;
  int row;

  // Write or read on an enabled edge
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

  // Find the number behind a key such as "gen_bank[" in the instance name
  function automatic int index_after(string path, string key);
    int value;
    for (int start = 0; start + key.len() <= path.len(); start++) begin
      if (path.substr(start, start + key.len() - 1) == key) begin
        value = 0;
        for (int digit = start + key.len(); digit < path.len(); digit++) begin
          if (path[digit] < "0" || path[digit] > "9") break;
          value = value * 10 + int'(path[digit] - "0");
        end
        return value;
      end
    end
    return -1;
  endfunction

  initial begin
    string path;
    path = $sformatf("%m");
    row = index_after(path, "gen_macro[");
    column = index_after(path, "gen_bank[");
    tag = "dtcm";
    if (column < 0) begin
      column = index_after(path, "gen_column[");
      tag = "itcm";
    end
    if (column < 0 || row < 0) $fatal(1, "gl_rams: cannot place the macro %s", path);
  end

  // Load the image of this macro
  always @(gl_pkg::load_count) begin
    string file;
    file = $sformatf("%s/%s_%0d_%0d.hex", gl_pkg::image_dir, tag, column, row);
    for (int word = 0; word < WORDS; word++) mem[word] = '0;
    $readmemh(file, mem);
    gl_pkg::images_loaded++;
  end

  // Compare the data bits with the expected contents, where the run gives them
  always @(gl_pkg::compare_count) begin
    int file;
    string name;
    name = $sformatf("%s/%s_%0d_%0d.expect", gl_pkg::image_dir, tag, column, row);
    file = $fopen(name, "r");
    if (file != 0) begin
      $fclose(file);
      $readmemh(name, expected);
      for (int word = 0; word < WORDS; word++) begin
        gl_pkg::words_compared++;
        if (mem[word][31:0] !== expected[word]) begin
          gl_pkg::word_mismatches++;
          if (gl_pkg::word_mismatches <= 10) begin
            $display("gl: %s column %0d row %0d word %0d holds %h, expected %h", tag, column, row, word,
                     mem[word][31:0], expected[word]);
          end
        end
      end
    end
  end

endmodule

// I-cache data macro
module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic [255:0] mem[256];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule

// I-cache tag macro
module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  logic [63:0] mem[128];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
