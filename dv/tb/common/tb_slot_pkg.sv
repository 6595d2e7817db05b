// Slot timing for the unit benches

package tb_slot_pkg;

  localparam int SLOT_SAMPLES = 7680;
  localparam int FFT_SIZE = 512;

  // Cyclic prefix of each symbol, longer on symbols 0 and 7
  function automatic int cp_length(int sym);
    return (sym == 0 || sym == 7) ? 40 : 36;
  endfunction

  // First sample of a symbol, cyclic prefix included
  function automatic int symbol_start(int sym);
    int start = 0;
    for (int earlier = 0; earlier < sym; earlier++) start += FFT_SIZE + cp_length(earlier);
    return start;
  endfunction

  // First sample after the cyclic prefix
  function automatic int useful_start(int sym);
    return symbol_start(sym) + cp_length(sym);
  endfunction

  // Bin of a 512-point FFT output in bit-reversed order
  function automatic int bit_reverse9(int value);
    int result = 0;
    for (int bit_index = 0; bit_index < 9; bit_index++) begin
      if (value[bit_index]) result |= 1 << (8 - bit_index);
    end
    return result;
  endfunction

endpackage
