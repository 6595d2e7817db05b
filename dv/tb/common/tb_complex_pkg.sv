// Complex arithmetic for the testbench models

package tb_complex_pkg;

  typedef struct {
    real re;
    real im;
  } complex_t;

  function automatic complex_t cmul(complex_t a, complex_t b);
    return '{a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re};
  endfunction

  function automatic complex_t cconj(complex_t a);
    return '{a.re, -a.im};
  endfunction

  function automatic complex_t cadd(complex_t a, complex_t b);
    return '{a.re + b.re, a.im + b.im};
  endfunction

endpackage
