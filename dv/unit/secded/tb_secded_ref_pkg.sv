// Reference SECDED encoders for unit testbenches

package tb_secded_ref;

  // Return the n-th value of a given width and weight, in ascending order
  function automatic int unsigned nth_of_weight(int unsigned width, int unsigned weight,
                                                int unsigned n);
    /*verilator no_inline_task*/
    int unsigned seen;
    seen = 0;
    for (int unsigned value = 0; value < (1 << width); value++) begin
      if ($countones(value) == weight) begin
        if (seen == n) begin
          return value;
        end
        seen++;
      end
    end
    $fatal(1, "no value %0d of weight %0d in %0d bits", n, weight, width);
    return 0;
  endfunction

  // Return the column of data bit j of the (39,32) code
  function automatic int unsigned col39(int unsigned j);
    /*verilator no_inline_task*/
    return nth_of_weight(7, 3, j);
  endfunction

  // Return the column of data bit j of the (72,64) code
  function automatic int unsigned col72(int unsigned j);
    /*verilator no_inline_task*/
    if (j < 56) begin
      return nth_of_weight(8, 3, j);
    end
    return nth_of_weight(8, 5, j - 56);
  endfunction

  // Return the column of word-address bit k of a DTCM word, from the specification's table
  function automatic int unsigned col_addr(int unsigned k);
    /*verilator no_inline_task*/
    int unsigned table_addr[17] = '{
        'h6a,
        'h56,
        'h4b,
        'h41,
        'h55,
        'h65,
        'h48,
        'h5c,
        'h66,
        'h69,
        'h60,
        'h50,
        'h72,
        'h44,
        'h42,
        'h53,
        'h4d
    };
    return table_addr[k];
  endfunction

  logic [6:0] tab39[32];
  logic [6:0] tab_addr[17];
  logic [7:0] tab72[64];
  bit built = 0;

  // Build the column tables once
  function automatic void build();
    if (built) begin
      return;
    end
    for (int unsigned j = 0; j < 32; j++) begin
      tab39[j] = 7'(col39(j));
    end
    for (int unsigned k = 0; k < 17; k++) begin
      tab_addr[k] = 7'(col_addr(k));
    end
    for (int unsigned j = 0; j < 64; j++) begin
      tab72[j] = 8'(col72(j));
    end
    built = 1;
  endfunction

  // Encode a 32-bit word, optionally with its DTCM word address
  function automatic logic [38:0] encode39(logic [31:0] data, logic [16:0] word_addr = '0);
    logic [6:0] check;
    build();
    check = '0;
    for (int unsigned i = 0; i < 7; i++) begin
      for (int unsigned j = 0; j < 32; j++) begin
        if (tab39[j][i]) begin
          check[i] ^= data[j];
        end
      end
      for (int unsigned k = 0; k < 17; k++) begin
        if (tab_addr[k][i]) begin
          check[i] ^= word_addr[k];
        end
      end
    end
    return {check, data};
  endfunction

  // Encode a 64-bit word
  function automatic logic [71:0] encode72(logic [63:0] data);
    logic [7:0] check;
    build();
    check = '0;
    for (int unsigned i = 0; i < 8; i++) begin
      for (int unsigned j = 0; j < 64; j++) begin
        if (tab72[j][i]) begin
          check[i] ^= data[j];
        end
      end
    end
    return {check, data};
  endfunction

endpackage
