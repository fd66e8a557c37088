// pip_model_exec.cpp: arithmetic, mask, reduction and permute execution of the reference model.
//
// Semantics: RISC-V "V" Vector Extension 1.0, sections 11 (integer), 12 (fixed point),
// 13 (floating point), 14 (reductions), 15 (mask) and 16 (permutes). Write policy: the
// project's documented choice (whole EGs, agnostic = all ones, EGs without body elements not
// written; mask destinations always tail-agnostic).
#include <cstring>

#include "pip_model_int.h"

namespace pip_model {

using u128 = unsigned __int128;
using s128 = __int128;

// ------------------------------------------------------------------------------------------
// Register access and destination handling
// ------------------------------------------------------------------------------------------
uint64_t Exec::vget(unsigned reg, uint64_t idx, unsigned eewb) const {
  const uint64_t off = (uint64_t)reg * m.vlenb + idx * eewb;
  if (off + eewb > m.vrf.size()) return 0;
  uint64_t v = 0;
  for (unsigned b = 0; b < eewb; b++) v |= (uint64_t)m.vrf[off + b] << (8 * b);
  return v;
}

bool Exec::mbit(unsigned reg, uint64_t idx) const {
  if (idx >= (uint64_t)m.vlenb * 8) return false;
  return (m.vrf[(uint64_t)reg * m.vlenb + idx / 8] >> (idx % 8)) & 1;
}

void Exec::dest_init(Dest& t, unsigned reg, unsigned eewb, unsigned nregs, uint64_t lo,
                     uint64_t hi) const {
  t.reg = reg;
  t.eewb = eewb;
  t.nregs = nregs;
  t.nel = eewb == 0 ? (uint64_t)m.vlenb * 8 : (uint64_t)nregs * m.vlenb / eewb;
  t.val.assign(t.nel, 0);
  t.st.assign(t.nel, ES_TAIL);
  t.lo = lo;
  t.hi = hi < t.nel ? hi : t.nel;
  for (uint64_t i = 0; i < t.nel && i < t.hi; i++) t.st[i] = i < lo ? ES_OLD : ES_INACT;
  t.mask_tail_ones = eewb == 0;
}

void Exec::dest_commit(const Dest& t) {
  if (t.lo >= t.hi) return;
  const bool mask = t.eewb == 0;
  const unsigned ngroups = mask ? m.egs : t.nregs * m.egs;
  const uint64_t per_eg = mask ? (uint64_t)m.dlenb * 8 : m.dlenb / t.eewb;
  std::vector<uint8_t> bytes(m.dlenb);
  for (unsigned g = 0; g < ngroups; g++) {
    const uint64_t e0 = g * per_eg, e1 = e0 + per_eg;
    if (!(e0 < t.hi && t.lo < e1)) continue;
    const unsigned reg = t.reg + g / m.egs, eg = g % m.egs;
    const uint64_t base = (uint64_t)reg * m.vlenb + (uint64_t)eg * m.dlenb;
    std::memcpy(bytes.data(), &m.vrf[base], m.dlenb);
    for (uint64_t e = e0; e < e1 && e < t.nel; e++) {
      bool ones = false, res = false;
      switch (t.st[e]) {
        case ES_OLD: break;
        case ES_RES: res = true; break;
        case ES_INACT: ones = vma; break;
        case ES_TAIL: ones = vta || t.mask_tail_ones; break;
      }
      if (!ones && !res) continue;
      if (mask) {
        const uint64_t bit = e - e0;
        const bool v = ones ? true : (t.val[e] & 1);
        uint8_t& by = bytes[bit / 8];
        by = (uint8_t)((by & ~(1u << (bit % 8))) | ((v ? 1u : 0u) << (bit % 8)));
      } else {
        const uint64_t v = ones ? ~0ULL : t.val[e];
        const uint64_t off = (e - e0) * t.eewb;
        for (unsigned b = 0; b < t.eewb; b++) bytes[off + b] = (uint8_t)(v >> (8 * b));
      }
    }
    EgWrite w;
    w.reg = reg;
    w.eg = eg;
    w.lanes.resize(m.cfg.lanes);
    for (unsigned l = 0; l < m.cfg.lanes; l++) {
      uint64_t v = 0;
      for (unsigned b = 0; b < 8; b++) v |= (uint64_t)bytes[8 * l + b] << (8 * b);
      w.lanes[l] = v;
    }
    egw.push_back(std::move(w));
  }
}

// ------------------------------------------------------------------------------------------
// Fixed-point rounding (section 12.1): rounding increment of v shifted right by d bits
// ------------------------------------------------------------------------------------------
static unsigned round_inc(u128 v, unsigned d, unsigned vxrm) {
  if (d == 0) return 0;
  const unsigned bd = (unsigned)((v >> d) & 1);
  const unsigned bd1 = (unsigned)((v >> (d - 1)) & 1);
  const bool rest = d >= 2 && (v & ((((u128)1) << (d - 1)) - 1)) != 0;
  const bool below = (v & ((((u128)1) << d) - 1)) != 0;
  switch (vxrm & 3) {
    case 0: return bd1;                          // rnu: round to nearest up
    case 1: return bd1 && (rest || bd);          // rne: round to nearest even
    case 2: return 0;                            // rdn: truncate
    default: return (!bd && below) ? 1 : 0;      // rod: round to odd (jam)
  }
}

static s128 roundoff_s(s128 v, unsigned d, unsigned vxrm) {
  return (v >> d) + round_inc((u128)v, d, vxrm);
}
static u128 roundoff_u(u128 v, unsigned d, unsigned vxrm) {
  return (v >> d) + round_inc(v, d, vxrm);
}

static uint64_t unbox(uint64_t v, unsigned sw) {
  if (sw == 32 && (v >> 32) != 0xffffffffULL) return 0x7fc00000ULL;
  return v & mask_bits(sw);
}

// Integer element operation. a: vs2, b: vs1 / scalar / immediate, c: old vd. Widths: sw is
// SEW in bits; a is 2*SEW wide for .w and narrowing forms; c is the destination width.
static uint64_t int_op(uint16_t iop, uint64_t a, uint64_t b, uint64_t c, unsigned sw,
                       unsigned vxrm, bool carry, bool& sat) {
  const uint64_t m = mask_bits(sw);
  const int64_t sa = sext(a, sw), sb = sext(b, sw);
  const int64_t smin = sw >= 64 ? INT64_MIN : -(int64_t(1) << (sw - 1));
  const int64_t smax = sw >= 64 ? INT64_MAX : (int64_t(1) << (sw - 1)) - 1;
  auto clip_s = [&](s128 v) -> uint64_t {
    if (v > smax) { sat = true; return (uint64_t)smax & m; }
    if (v < smin) { sat = true; return (uint64_t)smin & m; }
    return (uint64_t)v & m;
  };
  const unsigned sh = (unsigned)(b & (sw - 1));
  const unsigned sh2 = (unsigned)(b & (2 * sw - 1));
  const unsigned w2 = 2 * sw;
  switch (iop) {
    case I_ADD: return (a + b) & m;
    case I_SUB: return (a - b) & m;
    case I_RSUB: return (b - a) & m;
    case I_MINU: return ((a & m) < (b & m) ? a : b) & m;
    case I_MIN: return (sa < sb ? a : b) & m;
    case I_MAXU: return ((a & m) > (b & m) ? a : b) & m;
    case I_MAX: return (sa > sb ? a : b) & m;
    case I_AND: return a & b & m;
    case I_OR: return (a | b) & m;
    case I_XOR: return (a ^ b) & m;
    case I_ADC: return (a + b + (carry ? 1 : 0)) & m;
    case I_SBC: return (a - b - (carry ? 1 : 0)) & m;
    case I_MVV: return b & m;
    case I_SADDU: {
      u128 s = (u128)(a & m) + (b & m);
      if (s > m) { sat = true; return m; }
      return (uint64_t)s;
    }
    case I_SADD: return clip_s((s128)sa + sb);
    case I_SSUBU: {
      if ((a & m) < (b & m)) { sat = true; return 0; }
      return (a - b) & m;
    }
    case I_SSUB: return clip_s((s128)sa - sb);
    case I_SLL: return (a << sh) & m;
    case I_SRL: return ((a & m) >> sh) & m;
    case I_SRA: return (uint64_t)(sa >> sh) & m;
    case I_SSRL: return (uint64_t)roundoff_u((u128)(a & m), sh, vxrm) & m;
    case I_SSRA: return (uint64_t)roundoff_s((s128)sa, sh, vxrm) & m;
    case I_NSRL: return ((a & mask_bits(w2)) >> sh2) & m;
    case I_NSRA: return (uint64_t)(sext(a, w2) >> sh2) & m;
    case I_NCLIPU: {
      u128 v = roundoff_u((u128)(a & mask_bits(w2)), sh2, vxrm);
      if (v > m) { sat = true; return m; }
      return (uint64_t)v;
    }
    case I_NCLIP: return clip_s(roundoff_s((s128)sext(a, w2), sh2, vxrm));
    case I_AADDU: return (uint64_t)roundoff_u((u128)(a & m) + (b & m), 1, vxrm) & m;
    case I_AADD: return (uint64_t)roundoff_s((s128)sa + sb, 1, vxrm) & m;
    case I_ASUBU: return (uint64_t)roundoff_s((s128)(a & m) - (s128)(b & m), 1, vxrm) & m;
    case I_ASUB: return (uint64_t)roundoff_s((s128)sa - sb, 1, vxrm) & m;
    case I_SMUL: {
      s128 p = (s128)sa * sb;
      return clip_s(roundoff_s(p, sw - 1, vxrm));
    }
    case I_DIVU: return (b & m) == 0 ? m : ((a & m) / (b & m)) & m;
    case I_REMU: return (b & m) == 0 ? (a & m) : ((a & m) % (b & m)) & m;
    case I_DIV:
      if (sb == 0) return m;
      if (sa == smin && sb == -1) return (uint64_t)smin & m;
      return (uint64_t)(sa / sb) & m;
    case I_REM:
      if (sb == 0) return a & m;
      if (sa == smin && sb == -1) return 0;
      return (uint64_t)(sa % sb) & m;
    case I_MUL: return (a * b) & m;
    case I_MULHU: return (uint64_t)(((u128)(a & m) * (b & m)) >> sw) & m;
    case I_MULH: return (uint64_t)(((s128)sa * sb) >> sw) & m;
    case I_MULHSU: return (uint64_t)(((s128)sa * (s128)(u128)(b & m)) >> sw) & m;
    case I_MADD: return (b * c + a) & m;
    case I_NMSUB: return (a - b * c) & m;
    case I_MACC: return (b * a + c) & m;
    case I_NMSAC: return (c - b * a) & m;
    // widening: results are 2*SEW wide (sw <= 32)
    case I_WADDU: return ((a & m) + (b & m)) & mask_bits(w2);
    case I_WADD: return ((uint64_t)sa + (uint64_t)sb) & mask_bits(w2);
    case I_WSUBU: return ((a & m) - (b & m)) & mask_bits(w2);
    case I_WSUB: return ((uint64_t)sa - (uint64_t)sb) & mask_bits(w2);
    case I_WADDU_W: return (a + (b & m)) & mask_bits(w2);
    case I_WADD_W: return (a + (uint64_t)sb) & mask_bits(w2);
    case I_WSUBU_W: return (a - (b & m)) & mask_bits(w2);
    case I_WSUB_W: return (a - (uint64_t)sb) & mask_bits(w2);
    case I_WMULU: return ((a & m) * (b & m)) & mask_bits(w2);
    case I_WMULSU: return (uint64_t)(sa * (int64_t)(b & m)) & mask_bits(w2);
    case I_WMUL: return (uint64_t)(sa * sb) & mask_bits(w2);
    case I_WMACCU: return (c + (a & m) * (b & m)) & mask_bits(w2);
    case I_WMACC: return (c + (uint64_t)(sa * sb)) & mask_bits(w2);
    case I_WMACCSU: return (c + (uint64_t)(sb * (int64_t)(a & m))) & mask_bits(w2);
    case I_WMACCUS: return (c + (uint64_t)((int64_t)(b & m) * sa)) & mask_bits(w2);
    default: return 0;
  }
}

// FP element operation (single-width, widening, conversions). a: vs2, b: vs1 / fs1, c: vd.
static uint64_t fp_op(uint16_t iop, uint64_t a, uint64_t b, uint64_t c, unsigned sw,
                      unsigned rm, uint8_t* fl) {
  using namespace fp;
  const unsigned w2 = 2 * sw, wh = sw / 2;
  switch (iop) {
    case I_FADD: return add(a, b, sw, rm, fl);
    case I_FSUB: return sub(a, b, sw, rm, fl);
    case I_FRSUB: return sub(b, a, sw, rm, fl);
    case I_FMUL: return mul(a, b, sw, rm, fl);
    case I_FDIV: return div(a, b, sw, rm, fl);
    case I_FRDIV: return div(b, a, sw, rm, fl);
    case I_FMIN: return min(a, b, sw, fl);
    case I_FMAX: return max(a, b, sw, fl);
    case I_FSGNJ: return (a & ~(1ULL << (sw - 1))) | (b & (1ULL << (sw - 1)));
    case I_FSGNJN: return (a & ~(1ULL << (sw - 1))) | (~b & (1ULL << (sw - 1)));
    case I_FSGNJX: return a ^ (b & (1ULL << (sw - 1)));
    // vd = +(vs1 * vd) + vs2 and variants (section 13.6)
    case I_FMADD: return fma(b, c, a, sw, rm, fl);
    case I_FNMADD: return fma(neg(b, sw), c, neg(a, sw), sw, rm, fl);
    case I_FMSUB: return fma(b, c, neg(a, sw), sw, rm, fl);
    case I_FNMSUB: return fma(neg(b, sw), c, a, sw, rm, fl);
    case I_FMACC: return fma(b, a, c, sw, rm, fl);
    case I_FNMACC: return fma(neg(b, sw), a, neg(c, sw), sw, rm, fl);
    case I_FMSAC: return fma(b, a, neg(c, sw), sw, rm, fl);
    case I_FNMSAC: return fma(neg(b, sw), a, c, sw, rm, fl);
    // widening: operands converted exactly to 2*SEW
    case I_FWADD:
      return add(cvt_f2f(a, sw, w2, rm, fl), cvt_f2f(b, sw, w2, rm, fl), w2, rm, fl);
    case I_FWSUB:
      return sub(cvt_f2f(a, sw, w2, rm, fl), cvt_f2f(b, sw, w2, rm, fl), w2, rm, fl);
    case I_FWADD_W: return add(a, cvt_f2f(b, sw, w2, rm, fl), w2, rm, fl);
    case I_FWSUB_W: return sub(a, cvt_f2f(b, sw, w2, rm, fl), w2, rm, fl);
    case I_FWMUL:
      return mul(cvt_f2f(a, sw, w2, rm, fl), cvt_f2f(b, sw, w2, rm, fl), w2, rm, fl);
    case I_FWMACC: case I_FWNMACC: case I_FWMSAC: case I_FWNMSAC: {
      uint64_t x = cvt_f2f(b, sw, w2, rm, fl), y = cvt_f2f(a, sw, w2, rm, fl);
      if (iop == I_FWNMACC || iop == I_FWNMSAC) x = neg(x, w2);
      uint64_t z = (iop == I_FWNMACC || iop == I_FWMSAC) ? neg(c, w2) : c;
      return fma(x, y, z, w2, rm, fl);
    }
    case I_FSQRT: return fp::sqrt(a, sw, rm, fl);
    case I_FRSQRT7: return rsqrt7(a, sw, fl);
    case I_FREC7: return rec7(a, sw, rm, fl);
    case I_FCLASS: return classify(a, sw);
    case I_FCVT_XU_F: return cvt_f2i(a, sw, sw, false, rm, fl);
    case I_FCVT_X_F: return cvt_f2i(a, sw, sw, true, rm, fl);
    case I_FCVT_RTZ_XU_F: return cvt_f2i(a, sw, sw, false, 1, fl);
    case I_FCVT_RTZ_X_F: return cvt_f2i(a, sw, sw, true, 1, fl);
    case I_FCVT_F_XU: return cvt_i2f(a, sw, false, sw, rm, fl);
    case I_FCVT_F_X: return cvt_i2f(a, sw, true, sw, rm, fl);
    case I_FWCVT_XU_F: return cvt_f2i(a, sw, w2, false, rm, fl);
    case I_FWCVT_X_F: return cvt_f2i(a, sw, w2, true, rm, fl);
    case I_FWCVT_RTZ_XU_F: return cvt_f2i(a, sw, w2, false, 1, fl);
    case I_FWCVT_RTZ_X_F: return cvt_f2i(a, sw, w2, true, 1, fl);
    case I_FWCVT_F_XU: return cvt_i2f(a, sw, false, w2, rm, fl);
    case I_FWCVT_F_X: return cvt_i2f(a, sw, true, w2, rm, fl);
    case I_FWCVT_F_F: return cvt_f2f(a, sw, w2, rm, fl);
    case I_FNCVT_XU_F: return cvt_f2i(a, w2, sw, false, rm, fl);
    case I_FNCVT_X_F: return cvt_f2i(a, w2, sw, true, rm, fl);
    case I_FNCVT_RTZ_XU_F: return cvt_f2i(a, w2, sw, false, 1, fl);
    case I_FNCVT_RTZ_X_F: return cvt_f2i(a, w2, sw, true, 1, fl);
    case I_FNCVT_F_XU: return cvt_i2f(a, w2, false, sw, rm, fl);
    case I_FNCVT_F_X: return cvt_i2f(a, w2, true, sw, rm, fl);
    case I_FNCVT_F_F: return cvt_f2f(a, w2, sw, rm, fl);
    case I_FNCVT_ROD_F_F: return cvt_f2f(a, w2, sw, 8, fl);  // 8: round to odd
    default: (void)wh; return 0;
  }
}

static bool is_uimm_op(uint16_t iop) {
  switch (iop) {
    case I_SLL: case I_SRL: case I_SRA: case I_SSRL: case I_SSRA: case I_NSRL: case I_NSRA:
    case I_NCLIPU: case I_NCLIP: case I_RGATHER: case I_SLIDEUP: case I_SLIDEDOWN:
      return true;
    default: return false;
  }
}

static bool is_fp_iop(uint16_t iop) { return iop >= I_FADD && iop <= I_FWREDOSUM; }

// Value of source 1 for element i (vector element, scalar operand A, or immediate), at
// width sw bits.
static uint64_t src1_scalar(const Exec& x, unsigned sw) {
  const unsigned imm = x.d.vs1;
  if (x.d.src1 == SRC1_IMM)
    return is_uimm_op(x.d.iop) ? imm : ((uint64_t)sext(imm, 5) & mask_bits(sw));
  if (is_fp_iop(x.d.iop)) return unbox(x.in.opa, sw);
  return x.in.opa & mask_bits(sw);
}

// ------------------------------------------------------------------------------------------
// Element-wise with vector destination
// ------------------------------------------------------------------------------------------
void Exec::run_elem() {
  const unsigned sw = sewb * 8;
  const unsigned ebd = 1u << d.eew_vd, eb2 = 1u << d.eew_vs2, eb1 = 1u << d.eew_vs1;
  const unsigned nregs = d.emul_vd > 0 ? 1u << d.emul_vd : 1;
  const bool fpop = is_fp_iop(d.iop);
  const bool v0data = d.iop == I_ADC || d.iop == I_SBC || d.iop == I_MERGE ||
                      d.iop == I_FMERGE;
  const uint64_t bsc = d.src1 == SRC1_VREG ? 0 : src1_scalar(*this, sw);
  Dest t;
  dest_init(t, d.vd, ebd, nregs, vstart, vl);
  bool sat = false;
  uint8_t fl = 0;
  for (uint64_t i = vstart; i < vl; i++) {
    if (!v0data && !active(i)) continue;
    const uint64_t a = d.vs2_rd ? vget(d.vs2, i, eb2) : 0;
    const uint64_t b = d.src1 == SRC1_VREG ? vget(d.vs1, i, eb1) : bsc;
    const uint64_t c = d.vd_rd ? vget(d.vd, i, ebd) : 0;
    uint64_t res;
    if (d.iop == I_MERGE || d.iop == I_FMERGE) {
      res = mbit(0, i) ? b : a;
    } else if (d.iop == I_FMV_VF) {
      res = b;
    } else if (d.iop == I_ZEXT) {
      res = a;
    } else if (d.iop == I_SEXT) {
      res = (uint64_t)sext(a, eb2 * 8) & mask_bits(sw);
    } else if (fpop) {
      res = fp_op(d.iop, a, b, c, sw, in.snap.frm, &fl);
    } else {
      res = int_op(d.iop, a, b, c, sw, in.snap.vxrm, !d.vm && mbit(0, i), sat);
    }
    t.val[i] = res;
    t.st[i] = ES_RES;
  }
  dest_commit(t);
  r.vxsat = sat;
  r.fflags = fl;
}

// ------------------------------------------------------------------------------------------
// Element-wise with mask destination: compares, vmadc, vmsbc
// ------------------------------------------------------------------------------------------
void Exec::run_cmp() {
  const unsigned sw = sewb * 8;
  const uint64_t m = mask_bits(sw);
  const bool carry_op = d.iop == I_MADC || d.iop == I_MSBC;
  const uint64_t bsc = d.src1 == SRC1_VREG ? 0 : src1_scalar(*this, sw);
  Dest t;
  dest_init(t, d.vd, 0, 1, vstart, vl);
  uint8_t fl = 0;
  for (uint64_t i = vstart; i < vl; i++) {
    if (!carry_op && !active(i)) continue;
    const uint64_t a = vget(d.vs2, i, sewb);
    const uint64_t b = d.src1 == SRC1_VREG ? vget(d.vs1, i, sewb) : bsc;
    const int64_t sa = sext(a, sw), sb = sext(b, sw);
    bool v = false;
    switch (d.iop) {
      case I_MADC: {
        const u128 s = (u128)(a & m) + (b & m) + ((!d.vm && mbit(0, i)) ? 1 : 0);
        v = (s >> sw) != 0;
        break;
      }
      case I_MSBC: {
        const s128 s = (s128)(a & m) - (s128)(b & m) - ((!d.vm && mbit(0, i)) ? 1 : 0);
        v = s < 0;
        break;
      }
      case I_MSEQ: v = (a & m) == (b & m); break;
      case I_MSNE: v = (a & m) != (b & m); break;
      case I_MSLTU: v = (a & m) < (b & m); break;
      case I_MSLT: v = sa < sb; break;
      case I_MSLEU: v = (a & m) <= (b & m); break;
      case I_MSLE: v = sa <= sb; break;
      case I_MSGTU: v = (a & m) > (b & m); break;
      case I_MSGT: v = sa > sb; break;
      case I_MFEQ: v = fp::eq(a, b, sw, &fl); break;
      case I_MFNE: v = !fp::eq(a, b, sw, &fl); break;
      case I_MFLT: v = fp::lt(a, b, sw, &fl); break;
      case I_MFLE: v = fp::le(a, b, sw, &fl); break;
      case I_MFGT: v = fp::lt(b, a, sw, &fl); break;
      case I_MFGE: v = fp::le(b, a, sw, &fl); break;
      default: break;
    }
    t.val[i] = v;
    t.st[i] = ES_RES;
  }
  dest_commit(t);
  r.fflags = fl;
}

// ------------------------------------------------------------------------------------------
// Mask-register logical (section 15.1)
// ------------------------------------------------------------------------------------------
void Exec::run_masklogic() {
  Dest t;
  dest_init(t, d.vd, 0, 1, vstart, vl);
  for (uint64_t i = vstart; i < vl; i++) {
    const bool a = mbit(d.vs2, i), b = mbit(d.vs1, i);
    bool v = false;
    switch (d.iop) {
      case I_MANDN: v = a && !b; break;
      case I_MAND: v = a && b; break;
      case I_MOR: v = a || b; break;
      case I_MXOR: v = a != b; break;
      case I_MORN: v = a || !b; break;
      case I_MNAND: v = !(a && b); break;
      case I_MNOR: v = !(a || b); break;
      case I_MXNOR: v = a == b; break;
      default: break;
    }
    t.val[i] = v;
    t.st[i] = ES_RES;
  }
  dest_commit(t);
}

// ------------------------------------------------------------------------------------------
// Reductions (section 14): result to element 0 of vd, other elements are tail
// ------------------------------------------------------------------------------------------
// Unordered FP reductions in the tree order of the permute specification ("Datapaths", FP
// reductions): leaves with identities, binary-counter pairing of the source EGs, fold from the
// lowest level up, lane pairs, the two binary32 slots of word 0, then vs1[0].
static uint64_t fred_tree(const Exec& x, unsigned lanes, unsigned dlenb, unsigned rm,
                          uint8_t* fl) {
  using Vec = std::vector<uint64_t>;  // slot i = lane word i / spw, slot i % spw
  const Decoded& d = x.d;
  const bool widen = d.iop == I_FWREDUSUM;
  const bool is_min = d.iop == I_FREDMIN, is_max = d.iop == I_FREDMAX;
  const unsigned sw = x.sewb * 8;
  const unsigned w = widen ? 64 : sw;  // width of the tree's operations
  const unsigned spw = 64 / w;         // slots per lane word
  const uint64_t epe = dlenb / x.sewb;
  const uint64_t n = (x.vl - 1) / epe + 1;  // source EGs up to vl's EG
  auto ident = [&](unsigned wi) -> uint64_t {
    if (is_min || is_max) return fp::canonical_nan(wi);
    return rm == 2 ? 0 : uint64_t(1) << (wi - 1);  // +0.0 under RDN, else -0.0
  };
  auto op = [&](uint64_t a, uint64_t b) -> uint64_t {
    if (is_min) return fp::min(a, b, w, fl);
    if (is_max) return fp::max(a, b, w, fl);
    return fp::add(a, b, w, rm, fl);
  };
  auto elem = [&](uint64_t i) -> uint64_t {
    return (i < x.vl && x.active(i)) ? x.vget(d.vs2, i, x.sewb) : ident(sw);
  };
  auto leaf = [&](uint64_t c) -> Vec {
    Vec v(lanes * spw);
    for (unsigned k = 0; k < lanes * spw; ++k) {
      if (widen) {
        const uint64_t lo = fp::cvt_f2f(elem(c * epe + 2 * k), 32, 64, rm, fl);
        const uint64_t hi = fp::cvt_f2f(elem(c * epe + 2 * k + 1), 32, 64, rm, fl);
        v[k] = fp::add(lo, hi, 64, rm, fl);
      } else {
        v[k] = elem(c * epe + k);
      }
    }
    return v;
  };
  auto vop = [&](const Vec& a, const Vec& b) {
    Vec r(a.size());
    for (size_t k = 0; k < a.size(); ++k) r[k] = op(a[k], b[k]);
    return r;
  };
  std::vector<std::pair<unsigned, Vec>> parts;  // levels decrease towards the back
  for (uint64_t c = 0; c < n; ++c) {
    Vec v = leaf(c);
    unsigned lvl = 0;
    while (!parts.empty() && parts.back().first == lvl) {
      v = vop(parts.back().second, v);
      parts.pop_back();
      ++lvl;
    }
    parts.emplace_back(lvl, v);
  }
  Vec v = parts.back().second;
  parts.pop_back();
  while (!parts.empty()) {
    v = vop(parts.back().second, v);
    parts.pop_back();
  }
  for (unsigned s = lanes / 2; s >= 1; s /= 2) {
    for (unsigned l = 0; l < s; ++l) {
      for (unsigned k = 0; k < spw; ++k) {
        v[l * spw + k] = op(v[l * spw + k], v[(l + s) * spw + k]);
      }
    }
  }
  uint64_t t = v[0];
  if (spw == 2) t = op(v[0], v[1]);
  return op(x.vget(d.vs1, 0, w / 8), t);
}

void Exec::run_red() {
  if (vl == 0) return;
  if (d.iop == I_FREDUSUM || d.iop == I_FWREDUSUM || d.iop == I_FREDMIN ||
      d.iop == I_FREDMAX) {
    // vfredmin and vfredmax without an active element copy vs1[0]: no NaN canonicalized, no
    // flag (section 14.3). The sums take the tree then too: op(vs1[0], identity) canonicalizes
    // a NaN and raises NV for a signalling one, which the section allows for them.
    bool any_active = false;
    for (uint64_t i = vstart; i < vl && !any_active; i++) any_active = active(i);
    uint8_t tfl = 0;
    const bool copy = (d.iop == I_FREDMIN || d.iop == I_FREDMAX) && !any_active;
    const uint64_t res = copy ? vget(d.vs1, 0, sewb)
                              : fred_tree(*this, m.cfg.lanes, m.dlenb, in.snap.frm, &tfl);
    Dest t;
    dest_init(t, d.vd, 1u << d.eew_vd, 1, 0, 1);
    t.val[0] = res;
    t.st[0] = ES_RES;
    dest_commit(t);
    r.fflags = tfl;
    return;
  }
  const unsigned sw = sewb * 8;
  const unsigned ebd = 1u << d.eew_vd;
  const unsigned wd = ebd * 8;
  const uint64_t md = mask_bits(wd);
  uint64_t acc = vget(d.vs1, 0, ebd);
  uint8_t fl = 0;
  const unsigned rm = in.snap.frm;
  for (uint64_t i = 0; i < vl; i++) {
    if (!active(i)) continue;
    const uint64_t e = vget(d.vs2, i, sewb);
    const int64_t se = sext(e, sw), sacc = sext(acc, wd);
    switch (d.iop) {
      case I_REDSUM: acc = (acc + e) & md; break;
      case I_REDAND: acc &= e; break;
      case I_REDOR: acc |= e; break;
      case I_REDXOR: acc ^= e; break;
      case I_REDMINU: acc = e < acc ? e : acc; break;
      case I_REDMIN: acc = se < sacc ? e : acc; break;
      case I_REDMAXU: acc = e > acc ? e : acc; break;
      case I_REDMAX: acc = se > sacc ? e : acc; break;
      case I_WREDSUMU: acc = (acc + e) & md; break;
      case I_WREDSUM: acc = (uint64_t)(sacc + se) & md; break;
      // Ordered sums in element order (the unordered forms use fred_tree)
      case I_FREDOSUM: acc = fp::add(acc, e, sw, rm, &fl); break;
      case I_FWREDOSUM:
        acc = fp::add(acc, fp::cvt_f2f(e, sw, wd, rm, &fl), wd, rm, &fl);
        break;
      default: break;
    }
  }
  Dest t;
  dest_init(t, d.vd, ebd, 1, 0, 1);
  t.val[0] = acc;
  t.st[0] = ES_RES;
  dest_commit(t);
  r.fflags = fl;
}

// ------------------------------------------------------------------------------------------
// Permutes, moves, mask unary operations
// ------------------------------------------------------------------------------------------
void Exec::run_special() {
  const unsigned sw = sewb * 8;
  const unsigned nregs = d.emul_vd > 0 ? 1u << d.emul_vd : 1;
  Dest t;
  switch (d.iop) {
    case I_MV_XS:
      r.xres_valid = true;
      r.xres = (uint64_t)sext(vget(d.vs2, 0, sewb), sw);
      return;
    case I_FMV_FS:
      r.xres_valid = true;
      r.xres = vget(d.vs2, 0, sewb);
      if (sw == 32) r.xres |= 0xffffffff00000000ULL;
      return;
    case I_CPOP: case I_FIRST: {
      uint64_t cnt = 0, first = ~0ULL;
      for (uint64_t i = 0; i < vl; i++) {
        if (active(i) && mbit(d.vs2, i)) {
          if (first == ~0ULL) first = i;
          cnt++;
        }
      }
      r.xres_valid = true;
      r.xres = d.iop == I_CPOP ? cnt : first;
      return;
    }
    case I_MV_SX: case I_FMV_SF:
      if (vl == 0 || vstart >= vl) return;
      dest_init(t, d.vd, sewb, 1, 0, 1);
      t.val[0] = d.iop == I_FMV_SF ? unbox(in.opa, sw) : (in.opa & mask_bits(sw));
      t.st[0] = ES_RES;
      dest_commit(t);
      return;
    case I_MSBF: case I_MSIF: case I_MSOF: {
      dest_init(t, d.vd, 0, 1, 0, vl);
      bool found = false;
      for (uint64_t i = 0; i < vl; i++) {
        if (!active(i)) continue;
        const bool b = mbit(d.vs2, i);
        bool v;
        if (d.iop == I_MSBF) v = !found && !b;
        else if (d.iop == I_MSIF) v = !found;
        else v = !found && b;
        if (b) found = true;
        t.val[i] = v;
        t.st[i] = ES_RES;
      }
      dest_commit(t);
      return;
    }
    case I_IOTA: {
      dest_init(t, d.vd, sewb, nregs, 0, vl);
      uint64_t cnt = 0;
      for (uint64_t i = 0; i < vl; i++) {
        if (!active(i)) continue;
        t.val[i] = cnt & mask_bits(sw);
        t.st[i] = ES_RES;
        if (mbit(d.vs2, i)) cnt++;
      }
      dest_commit(t);
      return;
    }
    case I_ID:
      dest_init(t, d.vd, sewb, nregs, vstart, vl);
      for (uint64_t i = vstart; i < vl; i++) {
        if (!active(i)) continue;
        t.val[i] = i & mask_bits(sw);
        t.st[i] = ES_RES;
      }
      dest_commit(t);
      return;
    case I_SLIDEUP: case I_SLIDEDOWN: case I_SLIDE1UP: case I_SLIDE1DOWN: case I_FSLIDE1UP:
    case I_FSLIDE1DOWN: case I_RGATHER: case I_RGATHEREI16: {
      dest_init(t, d.vd, sewb, nregs, vstart, vl);
      const uint64_t off = d.src1 == SRC1_IMM ? d.vs1 : in.opa;  // XLEN, not truncated
      const uint64_t xs = (d.iop == I_FSLIDE1UP || d.iop == I_FSLIDE1DOWN)
                              ? unbox(in.opa, sw) : (in.opa & mask_bits(sw));
      for (uint64_t i = vstart; i < vl; i++) {
        if (d.iop == I_SLIDEUP && i < off) {
          t.st[i] = ES_OLD;  // section 16.3.1: elements below OFFSET are unchanged
          continue;
        }
        if (!active(i)) continue;
        uint64_t v = 0;
        switch (d.iop) {
          case I_SLIDEUP: v = vget(d.vs2, i - off, sewb); break;
          case I_SLIDEDOWN:
            v = (off < vlmax && i + off < vlmax) ? vget(d.vs2, i + off, sewb) : 0;
            break;
          case I_SLIDE1UP: case I_FSLIDE1UP: v = i == 0 ? xs : vget(d.vs2, i - 1, sewb); break;
          case I_SLIDE1DOWN: case I_FSLIDE1DOWN:
            v = i + 1 == vl ? xs : vget(d.vs2, i + 1, sewb);
            break;
          case I_RGATHER: {
            const uint64_t idx = d.src1 == SRC1_VREG ? vget(d.vs1, i, sewb) : off;
            v = idx < vlmax ? vget(d.vs2, idx, sewb) : 0;
            break;
          }
          default: {
            const uint64_t idx = vget(d.vs1, i, 2);
            v = idx < vlmax ? vget(d.vs2, idx, sewb) : 0;
            break;
          }
        }
        t.val[i] = v;
        t.st[i] = ES_RES;
      }
      dest_commit(t);
      return;
    }
    case I_COMPRESS: {
      dest_init(t, d.vd, sewb, nregs, 0, vl);
      for (uint64_t i = 0; i < t.nel; i++) t.st[i] = ES_TAIL;
      uint64_t cnt = 0;
      for (uint64_t i = 0; i < vl; i++) {
        if (!mbit(d.vs1, i)) continue;
        t.val[cnt] = vget(d.vs2, i, sewb);
        t.st[cnt] = ES_RES;
        cnt++;
      }
      dest_commit(t);
      return;
    }
    case I_MVNR: {
      const unsigned eb = 1u << d.eew_vd;
      dest_init(t, d.vd, eb, nregs, vstart, d.evl);
      for (uint64_t i = vstart; i < d.evl; i++) {
        t.val[i] = vget(d.vs2, i, eb);
        t.st[i] = ES_RES;
      }
      dest_commit(t);
      return;
    }
    default: return;
  }
}

// ------------------------------------------------------------------------------------------
// Dispatch of one decoded, legal instruction
// ------------------------------------------------------------------------------------------
void Exec::run() {
  const Snapshot& s = in.snap;
  sewb = 1u << (s.vtype.vsew & 3);
  lmul = s.vtype.vlmul < 4 ? s.vtype.vlmul : (int)s.vtype.vlmul - 8;
  vlmax = lmul >= 0 ? ((uint64_t)m.vlenb << lmul) / sewb : ((uint64_t)m.vlenb >> -lmul) / sewb;
  vl = s.vl < vlmax ? s.vl : vlmax;
  vstart = s.vstart;
  vma = s.vtype.vma;
  vta = s.vtype.vta;
  switch (d.cls) {
    case CLS_ELEM: run_elem(); break;
    case CLS_CMP: run_cmp(); break;
    case CLS_MASKLOGIC: run_masklogic(); break;
    case CLS_RED: run_red(); break;
    case CLS_SPECIAL: run_special(); break;
    case CLS_MEM: run_mem(); break;
    default: break;
  }
}

}  // namespace pip_model
