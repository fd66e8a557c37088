// host_gen_mul: the multiply and divide groups of the random program (ARITH1 on the shared
// cluster): integer multiply, multiply-add, widening multiply (and multiply-add), vsmul and
// integer divide/remainder, in their .vv and .vx forms; one weight per group (env_cfg w_imul,
// w_imacc, w_iwmul, w_smul, w_idiv). Drawn by host_gen_arith::gen().
class host_gen_mul extends host_gen_arith;
  function new(host_rand_ctx c);
    super.new(c);
    build_table();
  endfunction

  // The ARITH1 instructions of doc/units/dec.rst (table ARITH1), RISC-V "V" Vector
  // Extension 1.0, sections 11.10 to 11.12 and 12.3.
  local function void build_table();
    int unsigned m2 = host_rand_ctx::F_MVV | host_rand_ctx::F_MVX;
    cop("vmul", 6'b100101, m2, host_rand_ctx::G_IMUL);
    cop("vmulh", 6'b100111, m2, host_rand_ctx::G_IMUL);
    cop("vmulhu", 6'b100100, m2, host_rand_ctx::G_IMUL);
    cop("vmulhsu", 6'b100110, m2, host_rand_ctx::G_IMUL);
    cop("vmacc", 6'b101101, m2, host_rand_ctx::G_IMACC, -1, -1, 0, 1);
    cop("vnmsac", 6'b101111, m2, host_rand_ctx::G_IMACC, -1, -1, 0, 1);
    cop("vmadd", 6'b101001, m2, host_rand_ctx::G_IMACC, -1, -1, 0, 1);
    cop("vnmsub", 6'b101011, m2, host_rand_ctx::G_IMACC, -1, -1, 0, 1);
    cop("vwmul", 6'b111011, m2, host_rand_ctx::G_IWMUL);
    cop("vwmulu", 6'b111000, m2, host_rand_ctx::G_IWMUL);
    cop("vwmulsu", 6'b111010, m2, host_rand_ctx::G_IWMUL);
    cop("vwmaccu", 6'b111100, m2, host_rand_ctx::G_IWMUL, -1, -1, 0, 1);
    cop("vwmacc", 6'b111101, m2, host_rand_ctx::G_IWMUL, -1, -1, 0, 1);
    cop("vwmaccsu", 6'b111111, m2, host_rand_ctx::G_IWMUL, -1, -1, 0, 1);
    cop("vwmaccus", 6'b111110, host_rand_ctx::F_MVX, host_rand_ctx::G_IWMUL, -1, -1, 0, 1);
    cop("vsmul", 6'b100111, host_rand_ctx::F_VV | host_rand_ctx::F_VX, host_rand_ctx::G_SMUL);
    cop("vdivu", 6'b100000, m2, host_rand_ctx::G_IDIV);
    cop("vdiv", 6'b100001, m2, host_rand_ctx::G_IDIV);
    cop("vremu", 6'b100010, m2, host_rand_ctx::G_IDIV);
    cop("vrem", 6'b100011, m2, host_rand_ctx::G_IDIV);
  endfunction
endclass : host_gen_mul
