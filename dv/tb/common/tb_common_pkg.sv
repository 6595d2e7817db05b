// Common testbench records

package tb_common_pkg;

`ifdef SNP_RAM_MACRO_MODEL
  localparam bit MACRO_VIEW = 1'b1;
`else
  localparam bit MACRO_VIEW = 1'b0;
`endif

  // Macro models seen under each RAM wrapper, keyed by probe path
  int macro_depth[string];
  int macro_width[string];
  longint macro_edges[string];

  function automatic bit under(string path, string prefix);
    return path.len() > prefix.len() && path.substr(0, prefix.len() - 1) == prefix;
  endfunction

  function automatic int macros_under(string prefix);
    int count = 0;
    foreach (macro_depth[path]) if (under(path, prefix)) count++;
    return count;
  endfunction

  function automatic longint edges_under(string prefix);
    longint edges = 0;
    foreach (macro_edges[path]) if (under(path, prefix)) edges += macro_edges[path];
    return edges;
  endfunction

  // Draw a word 32 bits at a time, the first draw in the top bits
  function automatic logic [1023:0] random_bits(int width);
    logic [1023:0] word = '0;
    for (int bit_index = 0; bit_index < width; bit_index += 32) begin
      word = (word << 32) | 1024'($urandom);
    end
    return word;
  endfunction

  // Report a wrapper that chose macros where flops were expected, or the reverse
  function automatic bit wrong_macro_use(string label, bit use_macro, bit expected);
    if (use_macro == expected) return 1'b0;
    $display("ERROR [%s] macro use %0d, expected %0d", label, use_macro, expected);
    return 1'b1;
  endfunction

  // Report a macro count other than expected under a RAM wrapper
  function automatic bit wrong_macro_count(string label, string prefix, int expected);
    if (macros_under(prefix) == expected) return 1'b0;
    $display("ERROR [%s] %0d macro models, expected %0d", label, macros_under(prefix), expected);
    return 1'b1;
  endfunction

endpackage
