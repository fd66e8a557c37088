// host_gen_fp: the FP groups of the random program (ARITH2 on the shared cluster): divide and
// square root, add/sub/mul with min/max and sign injection, fused multiply-adds, widening FP,
// compares with classify, merge and moves, conversions of every kind, vfrec7/vfrsqrt7, in
// their .vv and .vf forms; one weight per group (env_cfg w_fdiv, w_farith, w_ffma, w_fwide,
// w_fcmp, w_fcvt, w_fest). Drawn by host_gen_arith::gen().
class host_gen_fp extends host_gen_arith;
  function new(host_rand_ctx c);
    super.new(c);
    build_table();
  endfunction

  // The ARITH2 instructions of doc/units/dec.rst (table ARITH2), RISC-V "V" Vector
  // Extension 1.0, section 13.
  local function void build_table();
    int unsigned f2 = host_rand_ctx::F_FVV | host_rand_ctx::F_FVF;
    cop("vfdiv", 6'b100000, f2, host_rand_ctx::G_FDIV);
    cop("vfrdiv", 6'b100001, host_rand_ctx::F_FVF, host_rand_ctx::G_FDIV);
    cop("vfsqrt", 6'b010011, host_rand_ctx::F_FVV, host_rand_ctx::G_FDIV, 'b00000);
    cop("vfadd", 6'b000000, f2, host_rand_ctx::G_FARITH);
    cop("vfsub", 6'b000010, f2, host_rand_ctx::G_FARITH);
    cop("vfrsub", 6'b100111, host_rand_ctx::F_FVF, host_rand_ctx::G_FARITH);
    cop("vfmul", 6'b100100, f2, host_rand_ctx::G_FARITH);
    cop("vfmin", 6'b000100, f2, host_rand_ctx::G_FARITH);
    cop("vfmax", 6'b000110, f2, host_rand_ctx::G_FARITH);
    cop("vfsgnj", 6'b001000, f2, host_rand_ctx::G_FARITH);
    cop("vfsgnjn", 6'b001001, f2, host_rand_ctx::G_FARITH);
    cop("vfsgnjx", 6'b001010, f2, host_rand_ctx::G_FARITH);
    cop("vfmadd", 6'b101000, f2, host_rand_ctx::G_FFMA, -1, -1, 0, 1);
    cop("vfnmadd", 6'b101001, f2, host_rand_ctx::G_FFMA, -1, -1, 0, 1);
    cop("vfmsub", 6'b101010, f2, host_rand_ctx::G_FFMA, -1, -1, 0, 1);
    cop("vfnmsub", 6'b101011, f2, host_rand_ctx::G_FFMA, -1, -1, 0, 1);
    cop("vfmacc", 6'b101100, f2, host_rand_ctx::G_FFMA, -1, -1, 0, 1);
    cop("vfnmacc", 6'b101101, f2, host_rand_ctx::G_FFMA, -1, -1, 0, 1);
    cop("vfmsac", 6'b101110, f2, host_rand_ctx::G_FFMA, -1, -1, 0, 1);
    cop("vfnmsac", 6'b101111, f2, host_rand_ctx::G_FFMA, -1, -1, 0, 1);
    cop("vfwadd", 6'b110000, f2, host_rand_ctx::G_FWIDE);
    cop("vfwsub", 6'b110010, f2, host_rand_ctx::G_FWIDE);
    cop("vfwadd.w", 6'b110100, f2, host_rand_ctx::G_FWIDE);
    cop("vfwsub.w", 6'b110110, f2, host_rand_ctx::G_FWIDE);
    cop("vfwmul", 6'b111000, f2, host_rand_ctx::G_FWIDE);
    cop("vfwmacc", 6'b111100, f2, host_rand_ctx::G_FWIDE, -1, -1, 0, 1);
    cop("vfwnmacc", 6'b111101, f2, host_rand_ctx::G_FWIDE, -1, -1, 0, 1);
    cop("vfwmsac", 6'b111110, f2, host_rand_ctx::G_FWIDE, -1, -1, 0, 1);
    cop("vfwnmsac", 6'b111111, f2, host_rand_ctx::G_FWIDE, -1, -1, 0, 1);
    cop("vmfeq", 6'b011000, f2, host_rand_ctx::G_FCMP);
    cop("vmfle", 6'b011001, f2, host_rand_ctx::G_FCMP);
    cop("vmflt", 6'b011011, f2, host_rand_ctx::G_FCMP);
    cop("vmfne", 6'b011100, f2, host_rand_ctx::G_FCMP);
    cop("vmfgt", 6'b011101, host_rand_ctx::F_FVF, host_rand_ctx::G_FCMP);
    cop("vmfge", 6'b011111, host_rand_ctx::F_FVF, host_rand_ctx::G_FCMP);
    cop("vfclass", 6'b010011, host_rand_ctx::F_FVV, host_rand_ctx::G_FCMP, 'b10000);
    cop("vfmerge", 6'b010111, host_rand_ctx::F_FVF, host_rand_ctx::G_FCMP, -1, 0);
    cop("vfmv.v.f", 6'b010111, host_rand_ctx::F_FVF, host_rand_ctx::G_FCMP, -1, 1, 1);
    cop("vfmv.s.f", 6'b010000, host_rand_ctx::F_FVF, host_rand_ctx::G_FCMP, -1, 1, 1);
    cop("vfcvt.xu.f", 6'b010010, host_rand_ctx::F_FVV, host_rand_ctx::G_FCVT, 'b00000);
    cop("vfcvt.x.f", 6'b010010, host_rand_ctx::F_FVV, host_rand_ctx::G_FCVT, 'b00001);
    cop("vfcvt.f.xu", 6'b010010, host_rand_ctx::F_FVV, host_rand_ctx::G_FCVT, 'b00010);
    cop("vfcvt.f.x", 6'b010010, host_rand_ctx::F_FVV, host_rand_ctx::G_FCVT, 'b00011);
    cop("vfcvt.rtz.xu.f", 6'b010010, host_rand_ctx::F_FVV, host_rand_ctx::G_FCVT, 'b00110);
    cop("vfcvt.rtz.x.f", 6'b010010, host_rand_ctx::F_FVV, host_rand_ctx::G_FCVT, 'b00111);
    cop("vfwcvt.xu.f", 6'b010010, host_rand_ctx::F_FVV, host_rand_ctx::G_FCVT, 'b01000);
    cop("vfwcvt.x.f", 6'b010010, host_rand_ctx::F_FVV, host_rand_ctx::G_FCVT, 'b01001);
    cop("vfwcvt.f.xu", 6'b010010, host_rand_ctx::F_FVV, host_rand_ctx::G_FCVT, 'b01010);
    cop("vfwcvt.f.x", 6'b010010, host_rand_ctx::F_FVV, host_rand_ctx::G_FCVT, 'b01011);
    cop("vfwcvt.f.f", 6'b010010, host_rand_ctx::F_FVV, host_rand_ctx::G_FCVT, 'b01100);
    cop("vfwcvt.rtz.xu.f", 6'b010010, host_rand_ctx::F_FVV, host_rand_ctx::G_FCVT, 'b01110);
    cop("vfwcvt.rtz.x.f", 6'b010010, host_rand_ctx::F_FVV, host_rand_ctx::G_FCVT, 'b01111);
    cop("vfncvt.xu.f", 6'b010010, host_rand_ctx::F_FVV, host_rand_ctx::G_FCVT, 'b10000);
    cop("vfncvt.x.f", 6'b010010, host_rand_ctx::F_FVV, host_rand_ctx::G_FCVT, 'b10001);
    cop("vfncvt.f.xu", 6'b010010, host_rand_ctx::F_FVV, host_rand_ctx::G_FCVT, 'b10010);
    cop("vfncvt.f.x", 6'b010010, host_rand_ctx::F_FVV, host_rand_ctx::G_FCVT, 'b10011);
    cop("vfncvt.f.f", 6'b010010, host_rand_ctx::F_FVV, host_rand_ctx::G_FCVT, 'b10100);
    cop("vfncvt.rod.f.f", 6'b010010, host_rand_ctx::F_FVV, host_rand_ctx::G_FCVT, 'b10101);
    cop("vfncvt.rtz.xu.f", 6'b010010, host_rand_ctx::F_FVV, host_rand_ctx::G_FCVT, 'b10110);
    cop("vfncvt.rtz.x.f", 6'b010010, host_rand_ctx::F_FVV, host_rand_ctx::G_FCVT, 'b10111);
    cop("vfrsqrt7", 6'b010011, host_rand_ctx::F_FVV, host_rand_ctx::G_FEST, 'b00100);
    cop("vfrec7", 6'b010011, host_rand_ctx::F_FVV, host_rand_ctx::G_FEST, 'b00101);
  endfunction
endclass : host_gen_fp
