// Front-end arithmetic helpers

// Include inside a module that defines PRODUCT_W and SUM_W. Call these
// functions from continuous assignments only, because the Yosys slang
// frontend turns the inputs of a function called from more than one clocked
// block into conflicting registers.

// Saturate to 16 bits
function signed [15:0] sat16;
  input signed [SUM_W-1:0] value;
  begin
    if (value > 34'sd32767) begin
      sat16 = 16'sh7fff;
    end else if (value < -34'sd32768) begin
      sat16 = -16'sh8000;
    end else begin
      sat16 = value[15:0];
    end
  end
endfunction

// Sign-extend a product
function signed [SUM_W-1:0] widen;
  input signed [PRODUCT_W-1:0] value;
  begin
    widen = {{(SUM_W - PRODUCT_W) {value[PRODUCT_W-1]}}, value};
  end
endfunction
