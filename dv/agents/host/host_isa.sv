// host_isa: RVV 1.0 encoders and snapshot arithmetic used by the host sequences (RISC-V "V"
// Vector Extension 1.0, sections 6 and 7 for the formats; encodings from pip_isa_pkg).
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

  // Registers of a group of EMUL = 2^l2 (at least one).
  static function int unsigned group_regs(int l2);
    return (l2 <= 0) ? 1 : (1 << l2);
  endfunction
endclass : host_isa
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
