// pip_model_decode.cpp: decode, legality and operand shapes of the Pipit-VPU reference model.
//
// Source of the rules: RISC-V "V" Vector Extension 1.0, sections 3.4 (vtype), 5.2 (register
// group overlap), 5.3 (masking), 6 (vstart), 7 (loads and stores), 11 to 17 (instruction
// formats and constraints) and the funct6 tables of section 19, plus the project's
// documented choices (vset* are illegal; FP only at SEW 32 and 64).
#include "pip_model_int.h"

namespace pip_model {

namespace {

enum Kind : uint8_t { K_NONE, K_VEC, K_MASK, K_ELT0, K_VEC16 };

struct Opnd {
  uint8_t kind = K_NONE;
  int8_t ew = 0;  // log2 EEW relative to SEW (K_VEC, K_ELT0)
};

enum Flag : uint32_t {
  F_VM1 = 1u << 0,       // vm must be 1
  F_VM0 = 1u << 1,       // vm must be 0
  F_VSTART0 = 1u << 2,   // vstart must be 0
  F_FP = 1u << 3,        // floating point: may set fflags
  F_RM = 1u << 4,        // uses the dynamic rounding mode
  F_SAT = 1u << 5,       // may set vxsat
  F_XRES = 1u << 6,      // scalar result
  F_VDRD = 1u << 7,      // vd is a true source
  F_NOOVL2 = 1u << 8,    // vd must not overlap vs2
  F_NOOVL1 = 1u << 9,    // vd must not overlap vs1
  F_NS1 = 1u << 11,      // vs1 read out of element order
  F_NS2 = 1u << 12,      // vs2 read out of element order
  F_NOV0 = 1u << 13,     // masked: a mask destination must not be v0 either
  F_VS2Z = 1u << 14,     // vs2 field must be zero (reserved otherwise)
};

// Allowed SEW sets (bit n: SEW = 8 << n).
constexpr uint8_t SEW_ALL = 0xf;
constexpr uint8_t SEW_FP = 0xc;    // 32, 64
constexpr uint8_t SEW_FPW = 0x4;   // 32 (widening FP: 32 -> 64)
constexpr uint8_t SEW_16_32 = 0x6;

struct Info {
  uint16_t iop = I_NONE;
  uint8_t unit = UNIT_ARITH0;
  uint8_t op = 0;
  uint8_t cls = CLS_NONE;
  Opnd vd, vs2, vs1;
  uint32_t flags = 0;
  uint8_t sews = SEW_ALL;
  bool scalar_src1 = false;  // src1 is operand A or the immediate (by funct3)
};

Opnd V(int ew = 0) { Opnd o; o.kind = K_VEC; o.ew = (int8_t)ew; return o; }
Opnd M() { Opnd o; o.kind = K_MASK; return o; }
Opnd E0(int ew = 0) { Opnd o; o.kind = K_ELT0; o.ew = (int8_t)ew; return o; }
Opnd N() { return Opnd(); }
Opnd V16() { Opnd o; o.kind = K_VEC16; return o; }

enum Form : uint8_t { FV = 1, FX = 2, FI = 4 };

// Integer and FP categories of OP-V.
constexpr unsigned OPIVV = 0, OPFVV = 1, OPMVV = 2, OPIVI = 3, OPIVX = 4, OPFVF = 5,
                   OPMVX = 6;

Info mk(uint16_t iop, uint8_t unit, uint8_t op, uint8_t cls, Opnd vd, Opnd vs2, Opnd vs1,
        uint32_t flags = 0, uint8_t sews = SEW_ALL) {
  Info i;
  i.iop = iop;
  i.unit = unit;
  i.op = op;
  i.cls = cls;
  i.vd = vd;
  i.vs2 = vs2;
  i.vs1 = vs1;
  i.flags = flags;
  i.sews = sews;
  return i;
}

// Integer OPI forms: returns false for a reserved encoding.
bool lookup_opi(unsigned f3, unsigned f6, bool vm, Info& r) {
  unsigned form = f3 == OPIVV ? FV : (f3 == OPIVX ? FX : FI);
  auto A0 = [&](unsigned forms, uint16_t iop, uint8_t op, Opnd vd, Opnd vs2, uint32_t fl = 0) {
    if (!(forms & form)) return false;
    r = mk(iop, UNIT_ARITH0, op, CLS_ELEM, vd, vs2, V(0), fl);
    return true;
  };
  switch (f6) {
    case 0x00: return A0(FV | FX | FI, I_ADD, VALU_ADD, V(), V());
    case 0x02: return A0(FV | FX, I_SUB, VALU_SUB, V(), V());
    case 0x03: return A0(FX | FI, I_RSUB, VALU_RSUB, V(), V());
    case 0x04: return A0(FV | FX, I_MINU, VALU_MINU, V(), V());
    case 0x05: return A0(FV | FX, I_MIN, VALU_MIN, V(), V());
    case 0x06: return A0(FV | FX, I_MAXU, VALU_MAXU, V(), V());
    case 0x07: return A0(FV | FX, I_MAX, VALU_MAX, V(), V());
    case 0x09: return A0(FV | FX | FI, I_AND, VALU_AND, V(), V());
    case 0x0a: return A0(FV | FX | FI, I_OR, VALU_OR, V(), V());
    case 0x0b: return A0(FV | FX | FI, I_XOR, VALU_XOR, V(), V());
    case 0x0c:
      r = mk(I_RGATHER, UNIT_PERM, PERM_RGATHER, CLS_SPECIAL, V(), V(), V(),
             F_NOOVL2 | F_NOOVL1 | F_NS2);
      return true;
    case 0x0e:
      if (form == FV)
        r = mk(I_RGATHEREI16, UNIT_PERM, PERM_RGATHEREI16, CLS_SPECIAL, V(), V(), V16(),
               F_NOOVL2 | F_NOOVL1 | F_NS2);
      else
        r = mk(I_SLIDEUP, UNIT_PERM, PERM_SLIDEUP, CLS_SPECIAL, V(), V(), V(),
               F_NOOVL2);
      return true;
    case 0x0f:
      if (form == FV) return false;
      r = mk(I_SLIDEDOWN, UNIT_PERM, PERM_SLIDEDOWN, CLS_SPECIAL, V(), V(), V(),
             F_NS2);
      return true;
    case 0x10: return A0(FV | FX | FI, I_ADC, VALU_ADC, V(), V(), F_VM0);
    case 0x11:
      if (!A0(FV | FX | FI, I_MADC, VALU_MADC, M(), V())) return false;
      r.cls = CLS_CMP;
      return true;
    case 0x12: return A0(FV | FX, I_SBC, VALU_SBC, V(), V(), F_VM0);
    case 0x13:
      if (!A0(FV | FX, I_MSBC, VALU_MSBC, M(), V())) return false;
      r.cls = CLS_CMP;
      return true;
    case 0x17:
      if (vm) {
        if (!A0(FV | FX | FI, I_MVV, VALU_MERGE, V(), N(), F_VS2Z)) return false;
      } else {
        if (!A0(FV | FX | FI, I_MERGE, VALU_MERGE, V(), V())) return false;
      }
      return true;
    case 0x18: case 0x19: case 0x1a: case 0x1b: case 0x1c: case 0x1d: case 0x1e:
    case 0x1f: {
      static const uint16_t iops[8] = {I_MSEQ, I_MSNE, I_MSLTU, I_MSLT, I_MSLEU, I_MSLE,
                                       I_MSGTU, I_MSGT};
      static const uint8_t ops[8] = {VALU_MSEQ, VALU_MSNE, VALU_MSLTU, VALU_MSLT, VALU_MSLEU,
                                     VALU_MSLE, VALU_MSGTU, VALU_MSGT};
      static const uint8_t forms[8] = {FV | FX | FI, FV | FX | FI, FV | FX, FV | FX,
                                       FV | FX | FI, FV | FX | FI, FX | FI, FX | FI};
      unsigned k = f6 - 0x18;
      if (!A0(forms[k], iops[k], ops[k], M(), V())) return false;
      r.cls = CLS_CMP;
      return true;
    }
    case 0x20: return A0(FV | FX | FI, I_SADDU, VALU_SADDU, V(), V(), F_SAT);
    case 0x21: return A0(FV | FX | FI, I_SADD, VALU_SADD, V(), V(), F_SAT);
    case 0x22: return A0(FV | FX, I_SSUBU, VALU_SSUBU, V(), V(), F_SAT);
    case 0x23: return A0(FV | FX, I_SSUB, VALU_SSUB, V(), V(), F_SAT);
    case 0x25: return A0(FV | FX | FI, I_SLL, VALU_SLL, V(), V());
    case 0x27:
      if (form == FI) {
        r = mk(I_MVNR, UNIT_ARITH0, VALU_MV_NR, CLS_SPECIAL, V(), V(), N(), F_VM1);
        return true;
      }
      r = mk(I_SMUL, UNIT_ARITH1, MUL_SMUL, CLS_ELEM, V(), V(), V(), F_SAT);
      return true;
    case 0x28: return A0(FV | FX | FI, I_SRL, VALU_SRL, V(), V());
    case 0x29: return A0(FV | FX | FI, I_SRA, VALU_SRA, V(), V());
    case 0x2a: return A0(FV | FX | FI, I_SSRL, VALU_SSRL, V(), V());
    case 0x2b: return A0(FV | FX | FI, I_SSRA, VALU_SSRA, V(), V());
    case 0x2c: return A0(FV | FX | FI, I_NSRL, VALU_NSRL, V(), V(1));
    case 0x2d: return A0(FV | FX | FI, I_NSRA, VALU_NSRA, V(), V(1));
    case 0x2e: return A0(FV | FX | FI, I_NCLIPU, VALU_NCLIPU, V(), V(1), F_SAT);
    case 0x2f: return A0(FV | FX | FI, I_NCLIP, VALU_NCLIP, V(), V(1), F_SAT);
    case 0x30: case 0x31:
      if (form != FV) return false;
      r = mk(f6 == 0x30 ? I_WREDSUMU : I_WREDSUM, UNIT_PERM,
             f6 == 0x30 ? PERM_WREDSUMU : PERM_WREDSUM, CLS_RED, E0(1), V(), E0(1),
             F_VSTART0 | F_NS2);
      return true;
    default: return false;
  }
}

bool lookup_opm(unsigned f3, unsigned f6, unsigned vs1f, unsigned vs2f, Info& r) {
  bool vv = f3 == OPMVV;
  auto A = [&](bool ok, uint16_t iop, uint8_t unit, uint8_t op, Opnd vd, Opnd vs2,
               uint32_t fl = 0) {
    if (!ok) return false;
    r = mk(iop, unit, op, CLS_ELEM, vd, vs2, V(0), fl);
    return true;
  };
  switch (f6) {
    case 0x00: case 0x01: case 0x02: case 0x03: case 0x04: case 0x05: case 0x06:
    case 0x07: {
      if (!vv) return false;
      static const uint16_t iops[8] = {I_REDSUM, I_REDAND, I_REDOR, I_REDXOR, I_REDMINU,
                                       I_REDMIN, I_REDMAXU, I_REDMAX};
      r = mk(iops[f6], UNIT_PERM, (uint8_t)(PERM_REDSUM + f6), CLS_RED, E0(), V(), E0(),
             F_VSTART0 | F_NS2);
      return true;
    }
    case 0x08: return A(true, I_AADDU, UNIT_ARITH0, VALU_AADDU, V(), V());
    case 0x09: return A(true, I_AADD, UNIT_ARITH0, VALU_AADD, V(), V());
    case 0x0a: return A(true, I_ASUBU, UNIT_ARITH0, VALU_ASUBU, V(), V());
    case 0x0b: return A(true, I_ASUB, UNIT_ARITH0, VALU_ASUB, V(), V());
    case 0x0e:
      if (vv) return false;
      r = mk(I_SLIDE1UP, UNIT_PERM, PERM_SLIDE1UP, CLS_SPECIAL, V(), V(), V(), F_NOOVL2);
      return true;
    case 0x0f:
      if (vv) return false;
      r = mk(I_SLIDE1DOWN, UNIT_PERM, PERM_SLIDE1DOWN, CLS_SPECIAL, V(), V(), V());
      return true;
    case 0x10:
      if (vv) {
        if (vs1f == 0x00) {
          r = mk(I_MV_XS, UNIT_PERM, PERM_MV_XS, CLS_SPECIAL, N(), E0(), N(),
                 F_VM1 | F_XRES | F_NS2);
          return true;
        }
        if (vs1f == 0x10 || vs1f == 0x11) {
          r = mk(vs1f == 0x10 ? I_CPOP : I_FIRST, UNIT_PERM,
                 vs1f == 0x10 ? PERM_CPOP : PERM_FIRST, CLS_SPECIAL, N(), M(), N(),
                 F_XRES | F_VSTART0);
          return true;
        }
        return false;
      }
      if (vs2f != 0) return false;
      r = mk(I_MV_SX, UNIT_ARITH0, VALU_MV_SX, CLS_SPECIAL, E0(), N(), V(), F_VM1);
      return true;
    case 0x12: {
      if (!vv) return false;
      int ew;
      bool sgn;
      switch (vs1f) {
        case 0x02: ew = -3; sgn = false; break;
        case 0x03: ew = -3; sgn = true; break;
        case 0x04: ew = -2; sgn = false; break;
        case 0x05: ew = -2; sgn = true; break;
        case 0x06: ew = -1; sgn = false; break;
        case 0x07: ew = -1; sgn = true; break;
        default: return false;
      }
      r = mk(sgn ? I_SEXT : I_ZEXT, UNIT_ARITH0, sgn ? VALU_SEXT : VALU_ZEXT, CLS_ELEM, V(),
             V(ew), N());
      return true;
    }
    case 0x14:
      if (!vv) return false;
      switch (vs1f) {
        case 0x01: case 0x02: case 0x03: {
          uint16_t iop = vs1f == 1 ? I_MSBF : (vs1f == 2 ? I_MSOF : I_MSIF);
          uint8_t op = vs1f == 1 ? PERM_MSBF : (vs1f == 2 ? PERM_MSOF : PERM_MSIF);
          r = mk(iop, UNIT_PERM, op, CLS_SPECIAL, M(), M(), N(),
                 F_NOOVL2 | F_VSTART0 | F_NOV0);
          return true;
        }
        case 0x10:
          r = mk(I_IOTA, UNIT_PERM, PERM_IOTA, CLS_SPECIAL, V(), M(), N(),
                 F_NOOVL2 | F_VSTART0);
          return true;
        case 0x11:
          r = mk(I_ID, UNIT_ARITH0, VALU_ID, CLS_SPECIAL, V(), N(), N(), F_VS2Z);
          return true;
        default: return false;
      }
    case 0x17:
      if (!vv) return false;
      r = mk(I_COMPRESS, UNIT_PERM, PERM_COMPRESS, CLS_SPECIAL, V(), V(), M(),
             F_VM1 | F_NOOVL1 | F_NOOVL2 | F_VSTART0);
      return true;
    case 0x18: case 0x19: case 0x1a: case 0x1b: case 0x1c: case 0x1d: case 0x1e:
    case 0x1f: {
      if (!vv) return false;
      static const uint16_t iops[8] = {I_MANDN, I_MAND, I_MOR, I_MXOR, I_MORN, I_MNAND,
                                       I_MNOR, I_MXNOR};
      static const uint8_t ops[8] = {VALU_MANDN, VALU_MAND, VALU_MOR, VALU_MXOR, VALU_MORN,
                                     VALU_MNAND, VALU_MNOR, VALU_MXNOR};
      r = mk(iops[f6 - 0x18], UNIT_ARITH0, ops[f6 - 0x18], CLS_MASKLOGIC, M(), M(), M(),
             F_VM1);
      return true;
    }
    case 0x20: return A(true, I_DIVU, UNIT_ARITH1, MUL_DIVU, V(), V());
    case 0x21: return A(true, I_DIV, UNIT_ARITH1, MUL_DIV, V(), V());
    case 0x22: return A(true, I_REMU, UNIT_ARITH1, MUL_REMU, V(), V());
    case 0x23: return A(true, I_REM, UNIT_ARITH1, MUL_REM, V(), V());
    case 0x24: return A(true, I_MULHU, UNIT_ARITH1, MUL_MULHU, V(), V());
    case 0x25: return A(true, I_MUL, UNIT_ARITH1, MUL_MUL, V(), V());
    case 0x26: return A(true, I_MULHSU, UNIT_ARITH1, MUL_MULHSU, V(), V());
    case 0x27: return A(true, I_MULH, UNIT_ARITH1, MUL_MULH, V(), V());
    case 0x29: return A(true, I_MADD, UNIT_ARITH1, MUL_MADD, V(), V(), F_VDRD);
    case 0x2b: return A(true, I_NMSUB, UNIT_ARITH1, MUL_NMSUB, V(), V(), F_VDRD);
    case 0x2d: return A(true, I_MACC, UNIT_ARITH1, MUL_MACC, V(), V(), F_VDRD);
    case 0x2f: return A(true, I_NMSAC, UNIT_ARITH1, MUL_NMSAC, V(), V(), F_VDRD);
    case 0x30: return A(true, I_WADDU, UNIT_ARITH0, VALU_WADDU, V(1), V());
    case 0x31: return A(true, I_WADD, UNIT_ARITH0, VALU_WADD, V(1), V());
    case 0x32: return A(true, I_WSUBU, UNIT_ARITH0, VALU_WSUBU, V(1), V());
    case 0x33: return A(true, I_WSUB, UNIT_ARITH0, VALU_WSUB, V(1), V());
    case 0x34: return A(true, I_WADDU_W, UNIT_ARITH0, VALU_WADDU, V(1), V(1));
    case 0x35: return A(true, I_WADD_W, UNIT_ARITH0, VALU_WADD, V(1), V(1));
    case 0x36: return A(true, I_WSUBU_W, UNIT_ARITH0, VALU_WSUBU, V(1), V(1));
    case 0x37: return A(true, I_WSUB_W, UNIT_ARITH0, VALU_WSUB, V(1), V(1));
    case 0x38: return A(true, I_WMULU, UNIT_ARITH1, MUL_WMULU, V(1), V());
    case 0x3a: return A(true, I_WMULSU, UNIT_ARITH1, MUL_WMULSU, V(1), V());
    case 0x3b: return A(true, I_WMUL, UNIT_ARITH1, MUL_WMUL, V(1), V());
    case 0x3c: return A(true, I_WMACCU, UNIT_ARITH1, MUL_WMACCU, V(1), V(), F_VDRD);
    case 0x3d: return A(true, I_WMACC, UNIT_ARITH1, MUL_WMACC, V(1), V(), F_VDRD);
    case 0x3e: return A(!vv, I_WMACCUS, UNIT_ARITH1, MUL_WMACCUS, V(1), V(), F_VDRD);
    case 0x3f: return A(true, I_WMACCSU, UNIT_ARITH1, MUL_WMACCSU, V(1), V(), F_VDRD);
    default: return false;
  }
}

bool lookup_opf(unsigned f3, unsigned f6, unsigned vs1f, unsigned vs2f, bool vm, Info& r) {
  bool vv = f3 == OPFVV;
  const uint32_t FR = F_FP | F_RM;
  auto A2 = [&](bool ok, uint16_t iop, uint8_t op, Opnd vd, Opnd vs2, uint32_t fl,
                uint8_t sews = SEW_FP, uint8_t cls = CLS_ELEM, uint8_t unit = UNIT_ARITH2) {
    if (!ok) return false;
    r = mk(iop, unit, op, cls, vd, vs2, V(0), fl, sews);
    return true;
  };
  switch (f6) {
    case 0x00: return A2(true, I_FADD, FP_ADD, V(), V(), FR);
    case 0x02: return A2(true, I_FSUB, FP_SUB, V(), V(), FR);
    case 0x27: return A2(!vv, I_FRSUB, FP_RSUB, V(), V(), FR);
    case 0x24: return A2(true, I_FMUL, FP_MUL, V(), V(), FR);
    case 0x20: return A2(true, I_FDIV, MUL_FDIV, V(), V(), FR, SEW_FP, CLS_ELEM, UNIT_ARITH1);
    case 0x21:
      return A2(!vv, I_FRDIV, MUL_FRDIV, V(), V(), FR, SEW_FP, CLS_ELEM, UNIT_ARITH1);
    case 0x04: return A2(true, I_FMIN, FP_MIN, V(), V(), F_FP);
    case 0x06: return A2(true, I_FMAX, FP_MAX, V(), V(), F_FP);
    case 0x08: return A2(true, I_FSGNJ, FP_SGNJ, V(), V(), 0);
    case 0x09: return A2(true, I_FSGNJN, FP_SGNJN, V(), V(), 0);
    case 0x0a: return A2(true, I_FSGNJX, FP_SGNJX, V(), V(), 0);
    case 0x01: case 0x03: case 0x05: case 0x07: {
      if (!vv) return false;
      uint16_t iop = f6 == 1 ? I_FREDUSUM : f6 == 3 ? I_FREDOSUM : f6 == 5 ? I_FREDMIN
                                                                         : I_FREDMAX;
      uint8_t op = f6 == 1 ? PERM_FREDUSUM : f6 == 3 ? PERM_FREDOSUM
                                                     : f6 == 5 ? PERM_FREDMIN : PERM_FREDMAX;
      uint32_t fl = F_FP | F_VSTART0 | F_NS2 | (f6 <= 3 ? (uint32_t)F_RM : 0u);
      r = mk(iop, UNIT_PERM, op, CLS_RED, E0(), V(), E0(), fl, SEW_FP);
      return true;
    }
    case 0x31: case 0x33:
      if (!vv) return false;
      r = mk(f6 == 0x31 ? I_FWREDUSUM : I_FWREDOSUM, UNIT_PERM,
             f6 == 0x31 ? PERM_FWREDUSUM : PERM_FWREDOSUM, CLS_RED, E0(1), V(), E0(1),
             FR | F_VSTART0 | F_NS2, SEW_FPW);
      return true;
    case 0x0e:
      if (vv) return false;
      r = mk(I_FSLIDE1UP, UNIT_PERM, PERM_FSLIDE1UP, CLS_SPECIAL, V(), V(), V(),
             F_NOOVL2, SEW_FP);
      return true;
    case 0x0f:
      if (vv) return false;
      r = mk(I_FSLIDE1DOWN, UNIT_PERM, PERM_FSLIDE1DOWN, CLS_SPECIAL, V(), V(), V(),
             0, SEW_FP);
      return true;
    case 0x10:
      if (vv) {
        if (vs1f != 0) return false;
        r = mk(I_FMV_FS, UNIT_PERM, PERM_FMV_FS, CLS_SPECIAL, N(), E0(), N(), F_VM1 | F_XRES | F_NS2,
               SEW_FP);
        return true;
      }
      if (vs2f != 0) return false;
      r = mk(I_FMV_SF, UNIT_ARITH2, FP_MV_SF, CLS_SPECIAL, E0(), N(), V(), F_VM1,
             SEW_FP);
      return true;
    case 0x12: {
      if (!vv) return false;
      uint16_t iop;
      uint8_t fop;
      Opnd vd = V(), vs2 = V();
      uint8_t sews = SEW_FP;
      uint32_t fl = F_FP;
      switch (vs1f) {
        case 0x00: iop = I_FCVT_XU_F; fop = FP_CVT_XU_F; fl |= F_RM; break;
        case 0x01: iop = I_FCVT_X_F; fop = FP_CVT_X_F; fl |= F_RM; break;
        case 0x02: iop = I_FCVT_F_XU; fop = FP_CVT_F_XU; fl |= F_RM; break;
        case 0x03: iop = I_FCVT_F_X; fop = FP_CVT_F_X; fl |= F_RM; break;
        case 0x06: iop = I_FCVT_RTZ_XU_F; fop = FP_CVT_RTZ_XU_F; break;
        case 0x07: iop = I_FCVT_RTZ_X_F; fop = FP_CVT_RTZ_X_F; break;
        case 0x08: iop = I_FWCVT_XU_F; fop = FP_WCVT_XU_F; vd = V(1); sews = SEW_FPW; fl |= F_RM; break;
        case 0x09: iop = I_FWCVT_X_F; fop = FP_WCVT_X_F; vd = V(1); sews = SEW_FPW; fl |= F_RM; break;
        case 0x0a: iop = I_FWCVT_F_XU; fop = FP_WCVT_F_XU; vd = V(1); sews = SEW_16_32; break;
        case 0x0b: iop = I_FWCVT_F_X; fop = FP_WCVT_F_X; vd = V(1); sews = SEW_16_32; break;
        case 0x0c: iop = I_FWCVT_F_F; fop = FP_WCVT_F_F; vd = V(1); sews = SEW_FPW; break;
        case 0x0e: iop = I_FWCVT_RTZ_XU_F; fop = FP_WCVT_RTZ_XU_F; vd = V(1); sews = SEW_FPW; break;
        case 0x0f: iop = I_FWCVT_RTZ_X_F; fop = FP_WCVT_RTZ_X_F; vd = V(1); sews = SEW_FPW; break;
        case 0x10: iop = I_FNCVT_XU_F; fop = FP_NCVT_XU_F; vs2 = V(1); sews = SEW_16_32; fl |= F_RM; break;
        case 0x11: iop = I_FNCVT_X_F; fop = FP_NCVT_X_F; vs2 = V(1); sews = SEW_16_32; fl |= F_RM; break;
        case 0x12: iop = I_FNCVT_F_XU; fop = FP_NCVT_F_XU; vs2 = V(1); sews = SEW_FPW; fl |= F_RM; break;
        case 0x13: iop = I_FNCVT_F_X; fop = FP_NCVT_F_X; vs2 = V(1); sews = SEW_FPW; fl |= F_RM; break;
        case 0x14: iop = I_FNCVT_F_F; fop = FP_NCVT_F_F; vs2 = V(1); sews = SEW_FPW; fl |= F_RM; break;
        case 0x15: iop = I_FNCVT_ROD_F_F; fop = FP_NCVT_ROD_F_F; vs2 = V(1); sews = SEW_FPW; break;
        case 0x16: iop = I_FNCVT_RTZ_XU_F; fop = FP_NCVT_RTZ_XU_F; vs2 = V(1); sews = SEW_16_32; break;
        case 0x17: iop = I_FNCVT_RTZ_X_F; fop = FP_NCVT_RTZ_X_F; vs2 = V(1); sews = SEW_16_32; break;
        default: return false;
      }
      r = mk(iop, UNIT_ARITH2, fop, CLS_ELEM, vd, vs2, N(), fl, sews);
      return true;
    }
    case 0x13:
      if (!vv) return false;
      switch (vs1f) {
        case 0x00:
          r = mk(I_FSQRT, UNIT_ARITH1, MUL_FSQRT, CLS_ELEM, V(), V(), N(), FR, SEW_FP);
          return true;
        case 0x04:
          r = mk(I_FRSQRT7, UNIT_ARITH2, FP_RSQRT7, CLS_ELEM, V(), V(), N(), F_FP, SEW_FP);
          return true;
        case 0x05:
          r = mk(I_FREC7, UNIT_ARITH2, FP_REC7, CLS_ELEM, V(), V(), N(), FR, SEW_FP);
          return true;
        case 0x10:
          r = mk(I_FCLASS, UNIT_ARITH2, FP_CLASS, CLS_ELEM, V(), V(), N(), 0, SEW_FP);
          return true;
        default: return false;
      }
    case 0x17:
      if (vv) return false;
      if (vm) return A2(true, I_FMV_VF, FP_MERGE, V(), N(), F_VS2Z);
      return A2(true, I_FMERGE, FP_MERGE, V(), V(), 0);
    case 0x18: case 0x19: case 0x1b: case 0x1c: case 0x1d: case 0x1f: {
      uint16_t iop;
      uint8_t op;
      switch (f6) {
        case 0x18: iop = I_MFEQ; op = FP_MEQ; break;
        case 0x19: iop = I_MFLE; op = FP_MLE; break;
        case 0x1b: iop = I_MFLT; op = FP_MLT; break;
        case 0x1c: iop = I_MFNE; op = FP_MNE; break;
        case 0x1d: iop = I_MFGT; op = FP_MGT; break;
        default: iop = I_MFGE; op = FP_MGE; break;
      }
      if (vv && (f6 == 0x1d || f6 == 0x1f)) return false;
      return A2(true, iop, op, M(), V(), F_FP, SEW_FP, CLS_CMP);
    }
    case 0x28: return A2(true, I_FMADD, FP_MADD, V(), V(), FR | F_VDRD);
    case 0x29: return A2(true, I_FNMADD, FP_NMADD, V(), V(), FR | F_VDRD);
    case 0x2a: return A2(true, I_FMSUB, FP_MSUB, V(), V(), FR | F_VDRD);
    case 0x2b: return A2(true, I_FNMSUB, FP_NMSUB, V(), V(), FR | F_VDRD);
    case 0x2c: return A2(true, I_FMACC, FP_MACC, V(), V(), FR | F_VDRD);
    case 0x2d: return A2(true, I_FNMACC, FP_NMACC, V(), V(), FR | F_VDRD);
    case 0x2e: return A2(true, I_FMSAC, FP_MSAC, V(), V(), FR | F_VDRD);
    case 0x2f: return A2(true, I_FNMSAC, FP_NMSAC, V(), V(), FR | F_VDRD);
    case 0x30: return A2(true, I_FWADD, FP_WADD, V(1), V(), FR, SEW_FPW);
    case 0x32: return A2(true, I_FWSUB, FP_WSUB, V(1), V(), FR, SEW_FPW);
    case 0x34: return A2(true, I_FWADD_W, FP_WADD, V(1), V(1), FR, SEW_FPW);
    case 0x36: return A2(true, I_FWSUB_W, FP_WSUB, V(1), V(1), FR, SEW_FPW);
    case 0x38: return A2(true, I_FWMUL, FP_WMUL, V(1), V(), FR, SEW_FPW);
    case 0x3c: return A2(true, I_FWMACC, FP_WMACC, V(1), V(), FR | F_VDRD, SEW_FPW);
    case 0x3d: return A2(true, I_FWNMACC, FP_WNMACC, V(1), V(), FR | F_VDRD, SEW_FPW);
    case 0x3e: return A2(true, I_FWMSAC, FP_WMSAC, V(1), V(), FR | F_VDRD, SEW_FPW);
    case 0x3f: return A2(true, I_FWNMSAC, FP_WNMSAC, V(1), V(), FR | F_VDRD, SEW_FPW);
    default: return false;
  }
}

// Register ranges of an operand: first register and count.
struct Range {
  int first = 0;
  int count = 0;
  int eewbits = 0;  // 1 for mask layout
  int emul = 0;     // log2 EMUL (0 for mask and element-0 operands)
};

bool overlaps(const Range& a, const Range& b) {
  return a.first < b.first + b.count && b.first < a.first + a.count;
}

// RISC-V "V" Vector Extension 1.0, section 5.2: legal overlap of a destination group with a
// source group of a different EEW.
bool overlap_ok(const Range& d, const Range& s) {
  if (!overlaps(d, s)) return true;
  if (d.eewbits == s.eewbits) return true;
  if (d.eewbits < s.eewbits) return d.first == s.first;
  return s.emul >= 0 && s.first + s.count == d.first + d.count;
}

}  // namespace

Vtype vtype_from_csr(uint64_t csr) {
  Vtype v;
  v.vill = (csr >> 63) & 1;
  v.vma = (csr >> 7) & 1;
  v.vta = (csr >> 6) & 1;
  v.vsew = (csr >> 3) & 7;
  v.vlmul = csr & 7;
  return v;
}

// Class of a recognized instruction for the built-class set.
static uint8_t insn_class(const Decoded& d, unsigned nf) {
  if (d.cls != CLS_MEM) {
    switch (d.unit) {
      case UNIT_ARITH1: return CLASS_ARITH1;
      case UNIT_ARITH2: return CLASS_ARITH2;
      case UNIT_PERM: return CLASS_PERM;
      default: return CLASS_ARITH0;
    }
  }
  const bool st = d.mem_store;
  if (d.mem_mop == 0 && d.mem_umop == 0x08) return st ? CLASS_ST_WHOLE : CLASS_LD_WHOLE;
  if (nf != 0 && d.mem_mop == 2) return CLASS_SEG_STRIDED;
  if (nf != 0 && (d.mem_mop & 1)) return CLASS_SEG_INDEXED;
  if (nf != 0) return CLASS_SEGMENT;
  if (d.mem_mop == 2) return st ? CLASS_ST_STRIDED : CLASS_LD_STRIDED;
  if (d.mem_mop & 1) return st ? CLASS_ST_INDEXED : CLASS_LD_INDEXED;
  if (d.mem_umop == 0x0b) return st ? CLASS_ST_MASK : CLASS_LD_MASK;
  if (!st && d.mem_umop == 0x10) return CLASS_LD_FOF;
  return st ? CLASS_ST_UNIT : CLASS_LD_UNIT;
}

Decoded Model::Impl::decode(uint32_t bits, const Snapshot& s) const {
  Decoded d = decode_rvv(bits, s);
  d.rvv_legal = d.legal;
  if (d.is_vector && d.iop != I_NONE) {
    d.iclass = insn_class(d, bits >> 29);
    if (!((cfg.built_classes >> d.iclass) & 1)) d.legal = false;
  }
  return d;
}

Decoded Model::Impl::decode_rvv(uint32_t bits, const Snapshot& s) const {
  Decoded d;
  d.bits = bits;
  const unsigned opc = bits & 0x7f;
  const unsigned f3 = (bits >> 12) & 7;
  const unsigned f6 = bits >> 26;
  const unsigned vs1f = (bits >> 15) & 31;
  const unsigned vs2f = (bits >> 20) & 31;
  d.vd = (bits >> 7) & 31;
  d.vs1 = (uint8_t)vs1f;
  d.vs2 = (uint8_t)vs2f;
  d.vm = (bits >> 25) & 1;
  d.v0_rd = !d.vm;

  // vtype validity: vill clear, SEW <= ELEN, LMUL not reserved, SEW <= LMUL * ELEN.
  const int sew_l = s.vtype.vsew;  // log2 bytes
  const int lmul_l = s.vtype.vlmul < 4 ? s.vtype.vlmul : (int)s.vtype.vlmul - 8;
  bool vt_ok = !s.vtype.vill && s.vtype.vsew <= 3 && s.vtype.vlmul != 4 &&
               (sew_l + 3) <= 6 + lmul_l;
  auto vlmax_of = [&](int eew_l, int emul_l) -> uint64_t {
    // EMUL * VLEN / EEW
    int sh = emul_l - eew_l;
    uint64_t v = vlenb;
    return sh >= 0 ? (v << sh) : (v >> (-sh));
  };

  bool legal = true;

  // ---------------------------------------------------------------- loads and stores
  if (opc == 0x07 || opc == 0x27) {
    const unsigned width = f3;
    int eew_l;
    switch (width) {
      case 0: eew_l = 0; break;
      case 5: eew_l = 1; break;
      case 6: eew_l = 2; break;
      case 7: eew_l = 3; break;
      default: return d;  // scalar FP load/store: not a vector instruction
    }
    d.is_vector = true;
    d.cls = CLS_MEM;
    d.evl = s.vl;
    d.unit = UNIT_LSU;
    const bool st = opc == 0x27;
    const unsigned nf = bits >> 29;
    const bool mew = (bits >> 28) & 1;
    const unsigned mop = (bits >> 26) & 3;
    d.iop = st ? I_STORE : I_LOAD;
    d.op = st ? LSU_STORE : LSU_LOAD;
    d.mem_store = st;
    d.mem_mop = (uint8_t)mop;
    d.mem_umop = mop == 0 ? (uint8_t)vs2f : 0;
    d.mem_nf = (uint8_t)nf;
    d.src1 = SRC1_XREG;
    d.vd_wr = !st;
    d.vd_rd = st;
    d.v0_rd = !d.vm;
    if (mew) legal = false;
    d.eew_vd = (uint8_t)eew_l;
    if (mop == 0 && vs2f == 0x08) {
      // whole register
      const unsigned nreg = nf + 1;
      if (nreg != 1 && nreg != 2 && nreg != 4 && nreg != 8) legal = false;
      if (!d.vm) legal = false;
      if (st && width != 0) legal = false;
      if (d.vd % nreg) legal = false;
      int nl = nreg == 1 ? 0 : nreg == 2 ? 1 : nreg == 4 ? 2 : 3;
      d.emul_vd = (int8_t)nl;
      d.evl = (uint64_t)nreg * vlenb >> eew_l;
      if (s.vstart >= d.evl) legal = false;
      d.legal = legal;
      return d;
    }
    if (!vt_ok || s.vl > vlmax_of(sew_l, lmul_l)) legal = false;
    if (mop == 0 && vs2f == 0x0b) {
      // mask load / store (no segment form)
      if (width != 0 || !d.vm || nf != 0) legal = false;
      d.emul_vd = 0;
      d.evl = (s.vl + 7) / 8;
      if (s.vstart >= vlenb) legal = false;
      d.legal = legal;
      return d;
    }
    if (mop == 0 && vs2f != 0 && !(vs2f == 0x10 && !st)) legal = false;
    int data_eew = eew_l, data_emul;
    if (mop == 1 || mop == 3) {
      // indexed: data at SEW / LMUL, index at the encoded EEW
      data_eew = sew_l;
      data_emul = lmul_l;
      int ix_emul = lmul_l + eew_l - sew_l;
      if (ix_emul < -3 || ix_emul > 3) legal = false;
      d.eew_vs2 = (uint8_t)eew_l;
      d.emul_vs2 = (int8_t)ix_emul;
      d.vs2_rd = true;
      d.nonseq_vs2 = true;
      if (ix_emul > 0 && (vs2f % (1u << ix_emul))) legal = false;
      if (!st && vt_ok && nf == 0) {
        Range rd{d.vd, data_emul > 0 ? 1 << data_emul : 1, 8 << data_eew, data_emul};
        Range rs{(int)vs2f, ix_emul > 0 ? 1 << ix_emul : 1, 8 << eew_l, ix_emul};
        if (!overlap_ok(rd, rs)) legal = false;
      }
      if (!st && vt_ok && nf != 0) {
        // Indexed segment load: no field group may overlap the index group (section 7.8.3).
        const int dn = (int)(nf + 1) * (data_emul > 0 ? 1 << data_emul : 1);
        const int xn = ix_emul > 0 ? 1 << ix_emul : 1;
        if ((int)d.vd < (int)vs2f + xn && (int)vs2f < (int)d.vd + dn) legal = false;
      }
    } else {
      data_emul = lmul_l + eew_l - sew_l;
    }
    if (data_emul < -3 || data_emul > 3) legal = false;
    d.eew_vd = (uint8_t)data_eew;
    d.emul_vd = (int8_t)data_emul;
    if (data_emul > 0 && (d.vd % (1u << data_emul))) legal = false;
    if (nf != 0) {
      // Segment: NF field groups of EMUL registers each (a fractional EMUL takes one
      // register), EMUL x NF <= 8, all of them inside v0..v31 (section 7.8).
      const unsigned fregs = data_emul > 0 ? 1u << data_emul : 1;
      if ((nf + 1) * fregs > 8 || d.vd + (nf + 1) * fregs > 32) legal = false;
    }
    if (!st && !d.vm && d.vd == 0) legal = false;
    if (vt_ok && s.vstart >= vlmax_of(data_eew, data_emul)) legal = false;
    d.legal = legal && vt_ok;
    return d;
  }

  // ---------------------------------------------------------------- OP-V
  if (opc != 0x57) return d;
  d.is_vector = true;
  if (f3 == 7) return d;  // vset*: stays in the host

  Info in;
  bool found;
  if (f3 == OPIVV || f3 == OPIVX || f3 == OPIVI) found = lookup_opi(f3, f6, d.vm, in);
  else if (f3 == OPMVV || f3 == OPMVX) found = lookup_opm(f3, f6, vs1f, vs2f, in);
  else found = lookup_opf(f3, f6, vs1f, vs2f, d.vm, in);
  if (!found) return d;

  d.iop = in.iop;
  d.evl = s.vl;
  d.cls = in.cls;
  d.unit = in.unit;
  d.op = in.op;
  const uint32_t fl = in.flags;
  if ((fl & F_VM1) && !d.vm) legal = false;
  if ((fl & F_VM0) && d.vm) legal = false;
  if ((fl & F_VS2Z) && vs2f != 0) legal = false;

  // Source 1: vector register for .vv forms of binary operations, operand A for .vx/.vf,
  // immediate for .vi. Unary encodings carry a sub-code in the vs1 field.
  if (in.vs1.kind != K_NONE) {
    if (f3 == OPIVV || f3 == OPMVV || f3 == OPFVV) d.src1 = SRC1_VREG;
    else if (f3 == OPIVI) d.src1 = SRC1_IMM;
    else d.src1 = SRC1_XREG;
  }
  if (d.src1 != SRC1_VREG) in.vs1 = N();

  const bool mvnr = in.iop == I_MVNR;
  if (mvnr) {
    const unsigned nreg = (vs1f & 7) + 1;
    if (vs1f > 7 || (nreg != 1 && nreg != 2 && nreg != 4 && nreg != 8)) legal = false;
    if (d.vd % nreg || vs2f % nreg) legal = false;
    const int eew = s.vtype.vsew <= 3 ? sew_l : 0;  // the snapshot's vsew, even with vill
    const int nl = nreg == 1 ? 0 : nreg == 2 ? 1 : nreg == 4 ? 2 : 3;
    d.vs2_rd = true;
    d.vd_wr = true;
    d.eew_vd = d.eew_vs2 = (uint8_t)eew;
    d.emul_vd = d.emul_vs2 = (int8_t)nl;
    d.evl = (uint64_t)nreg * vlenb >> eew;
    if (s.vstart >= d.evl) legal = false;
    d.legal = legal;
    return d;
  }

  if (!vt_ok || s.vl > vlmax_of(sew_l, lmul_l)) legal = false;
  if (!((in.sews >> (sew_l & 3)) & 1)) legal = false;
  if ((fl & F_RM) && s.frm > 4) legal = false;
  if ((fl & F_VSTART0) && s.vstart != 0) legal = false;
  if (vt_ok && s.vstart >= vlmax_of(sew_l, lmul_l)) legal = false;

  // Operand shapes
  Range rg[3];  // vd, vs2, vs1
  const Opnd* ops[3] = {&in.vd, &in.vs2, &in.vs1};
  const int regs[3] = {d.vd, (int)vs2f, (int)vs1f};
  uint8_t eew_o[3] = {0, 0, 0};
  int8_t emul_o[3] = {0, 0, 0};
  for (int k = 0; k < 3; k++) {
    const Opnd& o = *ops[k];
    int eew = 0, emul = 0;
    switch (o.kind) {
      case K_NONE: continue;
      case K_MASK: rg[k] = Range{regs[k], 1, 1, 0}; break;
      case K_VEC16: eew = 1; emul = lmul_l + 1 - sew_l; break;
      case K_VEC: eew = sew_l + o.ew; emul = lmul_l + o.ew; break;
      case K_ELT0: eew = sew_l + o.ew; emul = 0; break;
    }
    if (o.kind == K_VEC || o.kind == K_VEC16 || o.kind == K_ELT0) {
      if (eew < 0 || eew > 3) legal = false;
      if (o.kind != K_ELT0 && (emul < -3 || emul > 3)) legal = false;
      if (emul > 0 && (regs[k] % (1 << emul))) legal = false;
      rg[k] = Range{regs[k], emul > 0 ? 1 << emul : 1, 8 << (eew & 7), emul};
    }
    eew_o[k] = (uint8_t)(eew & 3);
    emul_o[k] = (int8_t)emul;
  }
  const bool vd_vec = in.vd.kind == K_VEC;
  const bool vd_grp = vd_vec || in.vd.kind == K_MASK;
  if (vd_grp) {
    for (int k = 1; k < 3; k++) {
      const uint8_t kk = ops[k]->kind;
      if (kk == K_NONE || kk == K_ELT0) continue;
      const bool strict = (k == 1 && (fl & F_NOOVL2)) || (k == 2 && (fl & F_NOOVL1));
      if (strict ? overlaps(rg[0], rg[k]) : !overlap_ok(rg[0], rg[k])) legal = false;
    }
  }
  // Section 5.3: a masked instruction's vector destination cannot overlap v0.
  if (!d.vm && ((vd_vec && rg[0].first == 0) || ((fl & F_NOV0) && d.vd == 0))) legal = false;

  d.vd_wr = in.vd.kind != K_NONE;
  d.vs2_rd = in.vs2.kind != K_NONE;
  d.vd_rd = (fl & F_VDRD) != 0;
  d.vd_mask = in.vd.kind == K_MASK;
  d.vs2_mask = in.vs2.kind == K_MASK;
  d.vs1_mask = in.vs1.kind == K_MASK;
  d.v0_rd = !d.vm;
  d.eew_vd = eew_o[0];
  d.eew_vs2 = eew_o[1];
  d.eew_vs1 = eew_o[2];
  d.emul_vd = emul_o[0];
  d.emul_vs2 = emul_o[1];
  d.emul_vs1 = emul_o[2];
  d.nonseq_vs1 = (fl & F_NS1) != 0;
  d.nonseq_vs2 = (fl & F_NS2) != 0;
  d.vxsat_wr = (fl & F_SAT) != 0;
  d.fp = (fl & F_FP) != 0;
  d.xres = (fl & F_XRES) != 0;
  d.legal = legal;
  return d;
}

}  // namespace pip_model
