package lib_tb_pkg;

  // reference models in lib_ref.cpp
  import "DPI-C" function void ref_cmul(
    input  int a_re,
    input  int a_im,
    input  int b_re,
    input  int b_im,
    input  int conj_b,
    input  int shift,
    input  int out_w,
    output int p_re,
    output int p_im
  );
  import "DPI-C" function void ref_norm(
    input longint value,
    input int w,
    output longint data,
    output int shift
  );
  import "DPI-C" function real ref_recip(
    input int mant,
    input int w
  );
  import "DPI-C" function void ref_rotate(
    input  real x,
    input  real y,
    input  real turns,
    output real out_x,
    output real out_y
  );
  import "DPI-C" function void ref_vector(
    input  real x,
    input  real y,
    output real magnitude,
    output real turns
  );
  import "DPI-C" function void ref_gold_prepare(
    input int cinit,
    input int first_pair,
    input int npairs
  );
  import "DPI-C" function int ref_gold_pair(input int index);

  // xorshift generator, so that every case keeps its own fixed stream
  class Rng;
    int unsigned state;

    function new(int unsigned seed);
      state = (seed == 0) ? 32'h1234_5678 : seed;
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int unsigned below(int unsigned limit);
      return next() % limit;
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function logic [511:0] bits(int width);
      logic [511:0] value;
      for (int i = 0; i < 16; i++) value[i*32+:32] = next();
      for (int i = width; i < 512; i++) value[i] = 1'b0;
      return value;
    endfunction
  endclass

  // one line per case, read by the unit makefile
  function automatic void report(string name, int errors, int checks);
    if (errors == 0 && checks > 0) $display("TEST %s PASS (%0d checks)", name, checks);
    else $display("TEST %s FAIL (%0d errors in %0d checks)", name, errors, checks);
  endfunction

endpackage
