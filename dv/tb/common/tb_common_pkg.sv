// Common testbench records

package tb_common_pkg;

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

endpackage
