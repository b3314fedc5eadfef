// Complex arithmetic in double precision for the analog models

typedef struct {
  real re;
  real im;
} dr_complex_t;

function automatic dr_complex_t dr_complex(real re, real im = 0.0);
  dr_complex_t z;
  z.re = re;
  z.im = im;
  return z;
endfunction

function automatic dr_complex_t dr_cadd(dr_complex_t a, dr_complex_t b);
  return dr_complex(a.re + b.re, a.im + b.im);
endfunction

function automatic dr_complex_t dr_cmul(dr_complex_t a, dr_complex_t b);
  return dr_complex(a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re);
endfunction

function automatic dr_complex_t dr_cscale(dr_complex_t a, real scale);
  return dr_complex(a.re * scale, a.im * scale);
endfunction

function automatic real dr_cabs(dr_complex_t a);
  return $sqrt(a.re * a.re + a.im * a.im);
endfunction

function automatic dr_complex_t dr_polar(real magnitude, real angle);
  return dr_complex(magnitude * $cos(angle), magnitude * $sin(angle));
endfunction

// Sample code of a port word (I in bits 15:0) in units of full scale
function automatic dr_complex_t dr_from_word(logic [31:0] word);
  return dr_complex(real'($signed(word[15:0])) / 32768.0, real'($signed(word[31:16])) / 32768.0);
endfunction

// FIR over a history whose element 0 is the newest sample
function automatic dr_complex_t dr_fir(const ref dr_complex_t taps[$],
                                       const ref dr_complex_t history[$]);
  dr_complex_t sum = dr_complex(0.0);
  foreach (taps[k]) sum = dr_cadd(sum, dr_cmul(taps[k], history[k]));
  return sum;
endfunction
