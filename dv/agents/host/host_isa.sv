// host_isa: RVV 1.0 encoders and snapshot arithmetic used by the host sequences (RISC-V "V"
// Vector Extension 1.0, sections 6 and 7 for the formats; encodings from pip_isa_pkg), and
// random operand values for floating-point and integer arithmetic, drawn to hit the IEEE 754
// special cases as often as normal numbers: signed zeros, infinities, quiet and signalling
// NaNs, subnormals, the smallest and largest normal numbers, values near 1, integers and
// halfway cases near the conversion limits, and pairs of nearly equal numbers (cancellation).
// The values serve the scalar arithmetic port's operands, the .vf scalar operands and the
// floating-point data in memory that vector loads bring into the register file.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class host_isa;
  // OP-V: funct6 | vm | vs2 | vs1/rs1/imm | funct3 | vd | opcode
  static function logic [31:0] opv(logic [5:0] f6, logic [2:0] f3, bit vm, int vs2, int vs1,
                                   int vd);
    return {f6, vm, 5'(vs2), 5'(vs1), f3, 5'(vd), pip_isa_pkg::OPC_OP_V};
  endfunction

  // Width field of a memory access for an element width in bytes (1, 2, 4, 8).
  static function logic [2:0] mem_width(int unsigned eew_bytes);
    case (eew_bytes)
      1: return pip_isa_pkg::MW_E8;
      2: return pip_isa_pkg::MW_E16;
      4: return pip_isa_pkg::MW_E32;
      default: return pip_isa_pkg::MW_E64;
    endcase
  endfunction

  // Unit-stride class load or store: nf | mew | mop | vm | lumop | rs1 | width | vd | opcode.
  static function logic [31:0] mem(bit store, int unsigned nf, bit vm, logic [4:0] umop, int rs1,
                                   logic [2:0] width, int vd);
    return {
      3'(nf),
      1'b0,
      pip_isa_pkg::MOP_UNIT,
      vm,
      umop,
      5'(rs1),
      width,
      5'(vd),
      store ? pip_isa_pkg::OPC_STORE_FP : pip_isa_pkg::OPC_LOAD_FP
    };
  endfunction

  // Strided or indexed load or store (RISC-V "V" Vector Extension 1.0, section 7.2): nf = 0 |
  // mew = 0 | mop | vm | rs2 (stride register) or vs2 (index group) | rs1 | width | vd.
  static function logic [31:0] mem_mop(bit store, logic [1:0] mop, bit vm, int rs2_vs2, int rs1,
                                       logic [2:0] width, int vd);
    return {
      3'b000,
      1'b0,
      mop,
      vm,
      5'(rs2_vs2),
      5'(rs1),
      width,
      5'(vd),
      store ? pip_isa_pkg::OPC_STORE_FP : pip_isa_pkg::OPC_LOAD_FP
    };
  endfunction

  // vlmul encoding of a log2 LMUL in -3 .. 3.
  static function logic [2:0] lmul_enc(int l2);
    return (l2 < 0) ? 3'(8 + l2) : 3'(l2);
  endfunction

  // log2 of LMUL from the vlmul encoding (-3 .. 3); 4 (reserved) gives 0.
  static function int lmul_l2(logic [2:0] vlmul);
    return vlmul[2] ? int'(vlmul) - 8 : int'(vlmul);
  endfunction

  // VLMAX = LMUL * VLEN / SEW.
  static function int unsigned vlmax(logic [2:0] vsew, logic [2:0] vlmul);
    int l2 = lmul_l2(vlmul) + $clog2(pip_cfg_pkg::VLEN) - (3 + int'(vsew));
    return (l2 < 0) ? 0 : (1 << l2);
  endfunction

  // SEW <= LMUL * ELEN (fractional LMUL rule of vsetvl).
  static function bit vtype_ok(logic [2:0] vsew, logic [2:0] vlmul);
    if (vsew > 3 || vlmul == pip_isa_pkg::LMUL_RSVD) return 0;
    return (3 + int'(vsew)) <= lmul_l2(vlmul) + 6;
  endfunction

  // An EMUL of 2^l2 that a register group can have (1/8 .. 8).
  static function bit emul_legal(int l2);
    return l2 >= -3 && l2 <= 3;
  endfunction

  // Registers of a group of EMUL = 2^l2 (at least one).
  static function int unsigned group_regs(int l2);
    return (l2 <= 0) ? 1 : (1 << l2);
  endfunction

  // ---- operand values
  static function int unsigned pick(int unsigned n);
    return $urandom % n;
  endfunction

  // A binary32 (w = 32) or binary64 (w = 64) bit pattern in the low w bits.
  static function logic [63:0] fp_value(int unsigned w);
    int unsigned eb = (w == 64) ? 11 : 8;
    int unsigned mb = (w == 64) ? 52 : 23;
    int unsigned bias = (w == 64) ? 1023 : 127;
    logic [63:0] emax = (64'd1 << eb) - 1;
    logic [63:0] mmask = (64'd1 << mb) - 1;
    logic [63:0] s = 64'($urandom % 2);
    logic [63:0] m = {$urandom, $urandom} & mmask;
    logic [63:0] e;
    case (pick(
        16
    ))
      0: e = 0;  // signed zero
      1: begin  // subnormal
        e = 0;
        if (m == 0) m = 1;
        if (pick(2) == 0) m = m >> pick(mb);
        if (m == 0) m = 1;
      end
      2: begin  // infinity
        e = emax;
        m = 0;
      end
      3: begin  // quiet NaN, random payload
        e = emax;
        m = m | (64'd1 << (mb - 1));
      end
      4: begin  // signalling NaN
        e = emax;
        m = m & ~(64'd1 << (mb - 1));
        if (m == 0) m = 1;
      end
      5: e = (pick(2) == 0) ? 1 : emax - 1;  // smallest or largest normal exponent
      6: begin  // largest finite or smallest normal exactly
        e = (pick(2) == 0) ? 1 : emax - 1;
        m = (e == 1) ? 0 : mmask;
      end
      7, 8: e = 64'(bias) - 2 + 64'(pick(5));  // near 1.0
      9: begin  // an integer or a halfway case, also near the 32/64-bit conversion limits
        int unsigned k = (pick(3) == 0) ? 31 : ((pick(2) == 0) ? 63 : pick(33));
        int unsigned fb = (k < mb) ? mb - k : 0;  // fraction bits below the units place
        if (fb != 0 && pick(2) == 0) fb--;  // keep the halves place: ties
        e = 64'(bias + k);
        m = m & ~((64'd1 << fb) - 1);
      end
      10: begin  // tiny numbers that round to subnormals in products
        e = 1 + 64'(pick(mb + 2));
      end
      default: e = 64'(pick(int'(emax) - 1) + 1);  // any normal number
    endcase
    return (s << (w - 1)) | (e << mb) | m;
  endfunction

  // A value close to v (same sign and exponent or a neighbouring one): cancellation and
  // ties in additions and comparisons.
  static function logic [63:0] fp_near(logic [63:0] v, int unsigned w);
    logic [63:0] d = 64'(pick(8));
    logic [63:0] mask = (w == 64) ? '1 : 64'hFFFF_FFFF;
    case (pick(
        4
    ))
      0: return v & mask;
      1: return (v + d) & mask;
      2: return (v - d) & mask;
      default: return (v ^ (64'd1 << (w - 1))) & mask;  // the negation
    endcase
  endfunction

  // A 64-bit register holding a binary32 value NaN-boxed; with p_nobox percent the upper
  // half is not all ones (the value is then read as the canonical NaN).
  static function logic [63:0] fp_box32(logic [31:0] v, int unsigned p_nobox);
    if (($urandom % 100) < p_nobox) return {$urandom | 32'h1, v} & ~64'h8000_0000_0000_0000;
    return {32'hFFFF_FFFF, v};
  endfunction

  // An FP register value of width w (32: NaN-boxed, see fp_box32).
  static function logic [63:0] fp_reg(int unsigned w, int unsigned p_nobox);
    logic [63:0] v = fp_value(w);
    return (w == 32) ? fp_box32(v[31:0], p_nobox) : v;
  endfunction

  // An integer operand: zero, small, all ones, extreme values of 32 and 64 bits, 32-bit
  // values with random upper halves (W forms), or random.
  static function logic [63:0] int_value();
    case (pick(
        10
    ))
      0: return 64'd0;
      1: return 64'(pick(16));
      2: return '1;
      3: return 64'h8000_0000_0000_0000;
      4: return 64'h7FFF_FFFF_FFFF_FFFF;
      5: return {$urandom, 32'h8000_0000};
      6: return {$urandom, 32'h7FFF_FFFF};
      7: return {$urandom, 32'hFFFF_FFFF};
      8: return 64'(-int'(pick(16)));
      default: return {$urandom, $urandom};
    endcase
  endfunction
endclass : host_isa
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
