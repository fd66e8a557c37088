// pip_model_test.cpp: directed self-test of the Pipit-VPU reference model.
//
// Every expected value below is derived by hand from the RISC-V "V" Vector Extension 1.0
// text (section cited at each check) and the project's documented write policy, never from
// the model. Prints one line per failed check and a final "TEST PASSED" or
// "TEST FAILED: <n> checks failed"; the exit code is 0 only on pass. Built with
// PIP_MODEL_DPI_TEST it provides pip_model_selftest() for the model_dpi bench instead of main.
#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "../pip_model.h"

using namespace pip_model;

namespace {

int g_checks = 0;
int g_fail = 0;

void check(bool ok, const std::string& what) {
  g_checks++;
  if (!ok) {
    g_fail++;
    std::printf("check failed: %s\n", what.c_str());
  }
}

template <typename T>
void check_eq(T got, T exp, const std::string& what) {
  char buf[160];
  std::snprintf(buf, sizeof buf, " (got 0x%llx, expected 0x%llx)", (unsigned long long)got,
                (unsigned long long)exp);
  check(got == exp, what + buf);
}

// ---- instruction encoders (RISC-V "V" 1.0, section 10 and section 7.3)
enum { IVV = 0, FVV = 1, MVV = 2, IVI = 3, IVX = 4, FVF = 5, MVX = 6 };
uint32_t opv(unsigned f6, unsigned vm, unsigned vs2, unsigned vs1, unsigned f3, unsigned vd) {
  return (f6 << 26) | (vm << 25) | (vs2 << 20) | (vs1 << 15) | (f3 << 12) | (vd << 7) | 0x57;
}
uint32_t vmem(bool st, unsigned nf, unsigned mop, unsigned vm, unsigned umop, unsigned width,
              unsigned vd) {
  return (nf << 29) | (mop << 26) | (vm << 25) | (umop << 20) | (10u << 15) | (width << 12) |
         (vd << 7) | (st ? 0x27u : 0x07u);
}
const unsigned W8 = 0, W16 = 5, W32 = 6, W64 = 7;

Snapshot snap(unsigned sew_enc, unsigned lmul_enc, uint64_t vl, uint64_t vstart = 0,
              bool vta = false, bool vma = false) {
  Snapshot s;
  s.vtype.vsew = (uint8_t)sew_enc;
  s.vtype.vlmul = (uint8_t)lmul_enc;
  s.vtype.vta = vta;
  s.vtype.vma = vma;
  s.vl = vl;
  s.vstart = vstart;
  return s;
}

Insn mk(uint32_t bits, const Snapshot& s, uint64_t opa = 0, uint64_t opb = 0) {
  Insn i;
  i.bits = bits;
  i.snap = s;
  i.opa = opa;
  i.opb = opb;
  return i;
}

// element access through the byte interface (the register file is little-endian per register)
void set_elem(Model& m, unsigned reg, unsigned idx, unsigned eewb, uint64_t v) {
  const unsigned vlenb = m.config().vlen / 8;
  for (unsigned b = 0; b < eewb; b++) {
    const unsigned off = idx * eewb + b;
    m.set_vreg_byte(reg + off / vlenb, off % vlenb, (uint8_t)(v >> (8 * b)));
  }
}
uint64_t elem(const Model& m, unsigned reg, unsigned idx, unsigned eewb) {
  const unsigned vlenb = m.config().vlen / 8;
  uint64_t v = 0;
  for (unsigned b = 0; b < eewb; b++) {
    const unsigned off = idx * eewb + b;
    v |= (uint64_t)m.vreg_byte(reg + off / vlenb, off % vlenb) << (8 * b);
  }
  return v;
}
void fill_reg(Model& m, unsigned reg, uint8_t v) {
  for (unsigned b = 0; b < m.config().vlen / 8; b++) m.set_vreg_byte(reg, b, v);
}

Config edge() { return Config{512, 4, 32}; }
Config hub() { return Config{128, 2, 16}; }

// ------------------------------------------------------------------------------------------
// Fixed-point rounding, section 12.1 (roundoff with vxrm rnu/rne/rdn/rod)
// ------------------------------------------------------------------------------------------
void test_vxrm() {
  // vssrl.vi vd, vs2, 2 at SEW=8 on 10 (2.5), 14 (3.5), 11 (2.75), 9 (2.25)
  const uint8_t in[4] = {10, 14, 11, 9};
  // rnu: + v[d-1]; rne: v[d-1] & (v[d-2:0] != 0 | v[d]); rdn: 0; rod: !v[d] & v[d-1:0] != 0
  const uint8_t exp[4][4] = {{3, 4, 3, 2}, {2, 4, 3, 2}, {2, 3, 2, 2}, {3, 3, 3, 3}};
  for (unsigned rm = 0; rm < 4; rm++) {
    Model m(hub());
    for (unsigned i = 0; i < 4; i++) set_elem(m, 8, i, 1, in[i]);
    Snapshot s = snap(0, 0, 4);
    s.vxrm = (uint8_t)rm;
    m.execute(mk(opv(0x2a, 1, 8, 2, IVI, 4), s));
    for (unsigned i = 0; i < 4; i++)
      check_eq<uint64_t>(elem(m, 4, i, 1), exp[rm][i],
                         "vssrl.vi vxrm=" + std::to_string(rm) + " elem " + std::to_string(i));
  }
  // vaadd.vv: (5 + 2) >> 1 = 3.5 -> rnu 4, rne 4, rdn 3, rod 3 (section 12.2)
  const uint8_t aexp[4] = {4, 4, 3, 3};
  for (unsigned rm = 0; rm < 4; rm++) {
    Model m(hub());
    set_elem(m, 8, 0, 1, 5);
    set_elem(m, 9, 0, 1, 2);
    Snapshot s = snap(0, 0, 1);
    s.vxrm = (uint8_t)rm;
    m.execute(mk(opv(0x09, 1, 8, 9, MVV, 4), s));
    check_eq<uint64_t>(elem(m, 4, 0, 1), aexp[rm], "vaadd.vv vxrm=" + std::to_string(rm));
  }
  // vaaddu.vv 255 + 255 = 510 >> 1 = 255: no overflow (section 12.2), rdn
  {
    Model m(hub());
    set_elem(m, 8, 0, 1, 0xff);
    set_elem(m, 9, 0, 1, 0xff);
    Snapshot s = snap(0, 0, 1);
    s.vxrm = 2;
    m.execute(mk(opv(0x08, 1, 8, 9, MVV, 4), s));
    check_eq<uint64_t>(elem(m, 4, 0, 1), 0xff, "vaaddu.vv no overflow");
  }
  // vasub.vv at SEW=8: (-128 - 127) = -255, >> 1 with rdn = -128 (0x80)
  {
    Model m(hub());
    set_elem(m, 8, 0, 1, 0x80);
    set_elem(m, 9, 0, 1, 0x7f);
    Snapshot s = snap(0, 0, 1);
    s.vxrm = 2;
    m.execute(mk(opv(0x0b, 1, 8, 9, MVV, 4), s));
    check_eq<uint64_t>(elem(m, 4, 0, 1), 0x80, "vasub.vv wide intermediate");
  }
  // vsmul.vv at SEW=8 (section 12.3): 0x80*0x80 saturates to 0x7f and sets vxsat;
  // 0x40*0x40 = 0.5*0.5 = 0.25 = 0x20 without saturation.
  {
    Model m(hub());
    set_elem(m, 8, 0, 1, 0x80);
    set_elem(m, 9, 0, 1, 0x80);
    set_elem(m, 8, 1, 1, 0x40);
    set_elem(m, 9, 1, 1, 0x40);
    const Result& r = m.execute(mk(opv(0x27, 1, 8, 9, IVV, 4), snap(0, 0, 2)));
    check_eq<uint64_t>(elem(m, 4, 0, 1), 0x7f, "vsmul saturation");
    check_eq<uint64_t>(elem(m, 4, 1, 1), 0x20, "vsmul 0.5*0.5");
    check(r.vxsat, "vsmul sets vxsat");
  }
  // vsaddu.vi with simm5 = -1 (treated as 0xff unsigned): 1 + 255 saturates to 255
  {
    Model m(hub());
    set_elem(m, 8, 0, 1, 1);
    const Result& r = m.execute(mk(opv(0x20, 1, 8, 0x1f, IVI, 4), snap(0, 0, 1)));
    check_eq<uint64_t>(elem(m, 4, 0, 1), 0xff, "vsaddu.vi sign-extended immediate");
    check(r.vxsat, "vsaddu.vi sets vxsat");
  }
}

// ------------------------------------------------------------------------------------------
// Narrowing clips, section 12.5
// ------------------------------------------------------------------------------------------
void test_nclip() {
  Model m(hub());
  // vs2 at 2*SEW = 16 bits: 0x1234, 0x8000, 0x00ff, 0xff00
  set_elem(m, 8, 0, 2, 0x1234);
  set_elem(m, 8, 1, 2, 0x8000);
  set_elem(m, 8, 2, 2, 0x00ff);
  set_elem(m, 8, 3, 2, 0xff00);
  Snapshot s = snap(0, 0, 4);  // SEW=8, LMUL=1: vs2 group is EMUL=2 (v8, v9)
  s.vxrm = 0;                  // rnu
  // vnclipu.wi v4, v8, 0: 0x1234 -> 0xff (sat), 0x8000 -> 0xff, 0x00ff -> 0xff, 0xff00 -> 0xff
  const Result& r1 = m.execute(mk(opv(0x2e, 1, 8, 0, IVI, 4), s));
  check_eq<uint64_t>(elem(m, 4, 0, 1), 0xff, "vnclipu 0x1234");
  check_eq<uint64_t>(elem(m, 4, 2, 1), 0xff, "vnclipu 0x00ff exact");
  check(r1.vxsat, "vnclipu vxsat");
  // vnclip.wi v5, v8, 1 (rnu): 0x1234>>1 -> 127 sat; -32768>>1 -> -128 sat;
  // 255/2 = 127.5 -> rounds to 128 -> saturates to 127; -256/2 = -128 exact, no sat alone
  const Result& r2 = m.execute(mk(opv(0x2f, 1, 8, 1, IVI, 5), s));
  check_eq<uint64_t>(elem(m, 5, 0, 1), 0x7f, "vnclip positive clip");
  check_eq<uint64_t>(elem(m, 5, 1, 1), 0x80, "vnclip negative clip");
  check_eq<uint64_t>(elem(m, 5, 2, 1), 0x7f, "vnclip rounding overflow clips");
  check_eq<uint64_t>(elem(m, 5, 3, 1), 0x80, "vnclip -256>>1");
  check(r2.vxsat, "vnclip vxsat");
  // vnclip.wi v6, v8, 2 on element 3 only (vl=4, vstart=3): -256 >> 2 = -64, no saturation
  Snapshot s3 = s;
  s3.vstart = 3;
  const Result& r3 = m.execute(mk(opv(0x2f, 1, 8, 2, IVI, 6), s3));
  check_eq<uint64_t>(elem(m, 6, 3, 1), 0xc0, "vnclip -256>>2");
  check(!r3.vxsat, "vnclip in range leaves vxsat clear");
  // vnsrl.wx shift amount uses log2(2*SEW) = 4 bits of rs1: 0x1234 >> (0x14 & 15 = 4) = 0x23
  m.execute(mk(opv(0x2c, 1, 8, 5, IVX, 7), snap(0, 0, 1), 0x14));
  check_eq<uint64_t>(elem(m, 7, 0, 1), 0x23, "vnsrl.wx shift amount bits");
}

// ------------------------------------------------------------------------------------------
// Carry and borrow, section 11.4
// ------------------------------------------------------------------------------------------
void test_carry() {
  Model m(hub());
  // SEW=8, vl=4: vs2 = {ff, 00, 05, 05}, vs1 = {00, 01, 05, 04}, v0 = 0b1111 (carry/borrow in)
  const uint8_t a[4] = {0xff, 0x00, 0x05, 0x05}, b[4] = {0x00, 0x01, 0x05, 0x04};
  for (unsigned i = 0; i < 4; i++) {
    set_elem(m, 8, i, 1, a[i]);
    set_elem(m, 9, i, 1, b[i]);
  }
  set_elem(m, 0, 0, 1, 0x0f);
  fill_reg(m, 4, 0x00);
  // vmadc.vvm v4, v8, v9, v0: carries of a+b+1 = {1, 0, 0, 0}
  m.execute(mk(opv(0x11, 0, 8, 9, IVV, 4), snap(0, 0, 4)));
  // bits 0..3 = 0b0001, tail bits 4..127 of the written EG are ones (mask tail agnostic)
  check_eq<uint64_t>(elem(m, 4, 0, 1), 0xf1, "vmadc.vvm carries + tail ones");
  check_eq<uint64_t>(elem(m, 4, 15, 1), 0xff, "vmadc.vvm tail ones at end of register");
  // vmadc.vv v5, v8, v9 (no carry in): {0, 0, 0, 0}
  fill_reg(m, 5, 0x00);
  m.execute(mk(opv(0x11, 1, 8, 9, IVV, 5), snap(0, 0, 4)));
  check_eq<uint64_t>(elem(m, 5, 0, 1), 0xf0, "vmadc.vv without carry");
  // vmsbc.vvm v6: borrows of a-b-1 = {0 (ff-0-1), 1 (0-1-1), 1 (5-5-1), 0 (5-4-1)}
  fill_reg(m, 6, 0x00);
  m.execute(mk(opv(0x13, 0, 8, 9, IVV, 6), snap(0, 0, 4)));
  check_eq<uint64_t>(elem(m, 6, 0, 1), 0xf6, "vmsbc.vvm borrows");
  // vmsbc.vv v7 (no borrow in): {0, 1, 0, 0}
  fill_reg(m, 7, 0x00);
  m.execute(mk(opv(0x13, 1, 8, 9, IVV, 7), snap(0, 0, 4)));
  check_eq<uint64_t>(elem(m, 7, 0, 1), 0xf2, "vmsbc.vv borrows");
  // vadc.vvm v10, v8, v9, v0: a + b + 1 = {00, 02, 0b, 0a}
  m.execute(mk(opv(0x10, 0, 8, 9, IVV, 10), snap(0, 0, 4)));
  check_eq<uint64_t>(elem(m, 10, 0, 1), 0x00, "vadc.vvm wrap");
  check_eq<uint64_t>(elem(m, 10, 2, 1), 0x0b, "vadc.vvm");
  // vadc.vvm with vd = v0 is reserved
  const Result& r = m.execute(mk(opv(0x10, 0, 8, 9, IVV, 0), snap(0, 0, 4)));
  check(r.trap && r.cause == CAUSE_ILLEGAL_INSN, "vadc.vvm vd=v0 illegal");
}

// ------------------------------------------------------------------------------------------
// Masks, policies and vstart (sections 3.4.3, 5.3, 5.4) with the project's EG write rule
// ------------------------------------------------------------------------------------------
void test_policies() {
  {
    // Edge-DSP: VLEN 512, DLEN 256: a register has 2 EGs of 32 bytes.
    Model m(edge());
    fill_reg(m, 4, 0x55);
    for (unsigned i = 0; i < 64; i++) {
      set_elem(m, 8, i, 1, i);
      set_elem(m, 9, i, 1, 0x10);
    }
    set_elem(m, 0, 0, 1, 0x0b);  // mask bits 0,1,3 set: element 2 and 4 inactive
    // vadd.vv v4, v8, v9, v0.t with vl=5, vstart=1, vma=1, vta=0
    const Result& r = m.execute(mk(opv(0x00, 0, 8, 9, IVV, 4), snap(0, 0, 5, 1, false, true)));
    check_eq<uint64_t>(elem(m, 4, 0, 1), 0x55, "prestart element undisturbed");
    check_eq<uint64_t>(elem(m, 4, 1, 1), 0x11, "active body element");
    check_eq<uint64_t>(elem(m, 4, 2, 1), 0xff, "inactive element, mask agnostic -> ones");
    check_eq<uint64_t>(elem(m, 4, 3, 1), 0x13, "active body element 3");
    check_eq<uint64_t>(elem(m, 4, 4, 1), 0xff, "inactive element 4");
    check_eq<uint64_t>(elem(m, 4, 5, 1), 0x55, "tail undisturbed");
    check(r.writes.size() == 1, "one EG written");
    check(m.wrote(r.seq, 4, 0) && !m.wrote(r.seq, 4, 1), "EG 0 written, EG 1 not");
    // lane 0 of EG 0 holds bytes 0..7: 55 11 ff 13 ff 55 55 55
    check_eq<uint64_t>(m.expected(r.seq, 4, 0, 0), 0x555555ff13ff1155ULL, "lane 0 word");
    check_eq<uint64_t>(m.expected(r.seq, 4, 1, 3), 0x5555555555555555ULL, "EG 1 unchanged");
  }
  {
    // same with vta=1, vma=0: tail of EG 0 becomes ones, EG 1 not written
    Model m(edge());
    fill_reg(m, 4, 0x55);
    set_elem(m, 0, 0, 1, 0x0b);
    const Result& r = m.execute(mk(opv(0x00, 0, 8, 9, IVV, 4), snap(0, 0, 5, 1, true, false)));
    check_eq<uint64_t>(elem(m, 4, 2, 1), 0x55, "inactive element, mask undisturbed");
    check_eq<uint64_t>(elem(m, 4, 31, 1), 0xff, "tail agnostic within written EG");
    check_eq<uint64_t>(elem(m, 4, 32, 1), 0x55, "EG without body element not written");
    check(r.writes.size() == 1, "only EG 0 written with vta=1");
  }
  {
    // vl = 0 and vstart >= vl write nothing (section 5.4)
    Model m(edge());
    const Result& r0 = m.execute(mk(opv(0x00, 1, 8, 9, IVV, 4), snap(0, 0, 0)));
    check(r0.writes.empty() && !r0.trap, "vl=0 writes nothing");
    const Result& r1 = m.execute(mk(opv(0x00, 1, 8, 9, IVV, 4), snap(0, 0, 4, 4)));
    check(r1.writes.empty() && !r1.trap, "vstart=vl writes nothing");
    // vstart >= VLMAX is illegal (project rule): VLMAX at SEW=8, LMUL=1 is 64
    const Result& r2 = m.execute(mk(opv(0x00, 1, 8, 9, IVV, 4), snap(0, 0, 64, 64)));
    check(r2.trap && r2.cause == CAUSE_ILLEGAL_INSN && r2.elem == 64, "vstart >= VLMAX");
  }
  {
    // LMUL=2 at Sensor-Hub (1 EG per register): vl=20 at SEW=8 touches both registers
    Model m(hub());
    fill_reg(m, 4, 0x11);
    fill_reg(m, 5, 0x11);
    const Result& r = m.execute(mk(opv(0x17, 1, 0, 7, IVI, 4), snap(0, 1, 20, 0, true)));
    check(r.writes.size() == 2, "vmv.v.i LMUL=2 writes two EGs");
    check_eq<uint64_t>(elem(m, 4, 0, 1), 7, "vmv.v.i element 0");
    check_eq<uint64_t>(elem(m, 4, 19, 1), 7, "vmv.v.i element 19");
    check_eq<uint64_t>(elem(m, 4, 20, 1), 0xff, "vmv.v.i tail agnostic in v5");
    // vl=16 fills only v4: v5 holds no body element and is not written
    fill_reg(m, 5, 0x11);
    const Result& r2 = m.execute(mk(opv(0x17, 1, 0, 7, IVI, 4), snap(0, 1, 16, 0, true)));
    check(r2.writes.size() == 1 && elem(m, 5, 0, 1) == 0x11, "v5 not written at vl=16");
  }
  {
    // compare into mask with masking (section 11.8 and 5.3): inactive bits follow vma,
    // tail bits are always ones
    Model m(hub());
    fill_reg(m, 4, 0x00);
    for (unsigned i = 0; i < 8; i++) set_elem(m, 8, i, 1, i);
    set_elem(m, 0, 0, 1, 0x0f);  // elements 0..3 active
    // vmseq.vi v4, v8, 2, v0.t, vl=6, vma=0: bit 2 set; bits 4,5 inactive undisturbed (0)
    m.execute(mk(opv(0x18, 0, 8, 2, IVI, 4), snap(0, 0, 6)));
    check_eq<uint64_t>(elem(m, 4, 0, 1), 0xc4, "vmseq.vi mask result and tail ones");
    check_eq<uint64_t>(elem(m, 4, 1, 1), 0xff, "mask tail ones");
    // vmsgtu.vi with simm5 = -1 compares against 0xff unsigned: nothing is greater
    fill_reg(m, 5, 0x00);
    m.execute(mk(opv(0x1e, 1, 8, 0x1f, IVI, 5), snap(0, 0, 8)));
    check_eq<uint64_t>(elem(m, 5, 0, 1), 0x00, "vmsgtu.vi -1");
  }
  {
    // vmerge.vxm / vmv.v.x: all body elements written regardless of mask (section 11.15)
    Model m(hub());
    for (unsigned i = 0; i < 4; i++) set_elem(m, 8, i, 2, 0x1000 + i);
    set_elem(m, 0, 0, 1, 0x05);
    m.execute(mk(opv(0x17, 0, 8, 1, IVX, 4), snap(1, 0, 4, 0, false, true), 0xabcd));
    check_eq<uint64_t>(elem(m, 4, 0, 2), 0xabcd, "vmerge selects scalar");
    check_eq<uint64_t>(elem(m, 4, 1, 2), 0x1001, "vmerge selects vs2");
  }
}

// ------------------------------------------------------------------------------------------
// Integer arithmetic corner cases (sections 11.9 to 11.14)
// ------------------------------------------------------------------------------------------
void test_int() {
  Model m(hub());
  // SEW=16: divide by zero and overflow (section 11.11)
  set_elem(m, 8, 0, 2, 1234);
  set_elem(m, 9, 0, 2, 0);
  set_elem(m, 8, 1, 2, 0x8000);
  set_elem(m, 9, 1, 2, 0xffff);
  m.execute(mk(opv(0x20, 1, 8, 9, MVV, 4), snap(1, 0, 2)));  // vdivu
  check_eq<uint64_t>(elem(m, 4, 0, 2), 0xffff, "vdivu by zero");
  m.execute(mk(opv(0x21, 1, 8, 9, MVV, 4), snap(1, 0, 2)));  // vdiv
  check_eq<uint64_t>(elem(m, 4, 0, 2), 0xffff, "vdiv by zero = -1");
  check_eq<uint64_t>(elem(m, 4, 1, 2), 0x8000, "vdiv overflow");
  m.execute(mk(opv(0x23, 1, 8, 9, MVV, 4), snap(1, 0, 2)));  // vrem
  check_eq<uint64_t>(elem(m, 4, 0, 2), 1234, "vrem by zero = dividend");
  check_eq<uint64_t>(elem(m, 4, 1, 2), 0, "vrem overflow = 0");
  // vmulhsu at SEW=16: (-2) * 0xffff (unsigned 65535) = -131070 = 0xfffe0002 -> high 0xfffe
  set_elem(m, 8, 0, 2, 0xfffe);
  set_elem(m, 9, 0, 2, 0xffff);
  m.execute(mk(opv(0x26, 1, 8, 9, MVV, 4), snap(1, 0, 1)));
  check_eq<uint64_t>(elem(m, 4, 0, 2), 0xfffe, "vmulhsu");
  // vwmul.vx at SEW=16: (-2) * 3 = -6 as 32 bits
  m.execute(mk(opv(0x3b, 1, 8, 1, MVX, 4), snap(1, 0, 1), 3));
  check_eq<uint64_t>(elem(m, 4, 0, 4), 0xfffffffaULL, "vwmul.vx");
  // vwaddu.wv: 2*SEW vs2 plus zero-extended vs1
  set_elem(m, 10, 0, 4, 0x0001ffff);
  set_elem(m, 9, 0, 2, 0xffff);
  m.execute(mk(opv(0x34, 1, 10, 9, MVV, 12), snap(1, 0, 1)));
  check_eq<uint64_t>(elem(m, 12, 0, 4), 0x0002fffeULL, "vwaddu.wv");
  // vsext.vf4 at SEW=32 from 8-bit 0x80 -> 0xffffff80; vzext.vf2 from 16-bit 0x8001
  set_elem(m, 9, 0, 1, 0x80);
  m.execute(mk(opv(0x12, 1, 9, 5, MVV, 4), snap(2, 0, 1)));
  check_eq<uint64_t>(elem(m, 4, 0, 4), 0xffffff80ULL, "vsext.vf4");
  set_elem(m, 9, 0, 2, 0x8001);
  m.execute(mk(opv(0x12, 1, 9, 6, MVV, 4), snap(2, 0, 1)));
  check_eq<uint64_t>(elem(m, 4, 0, 4), 0x8001ULL, "vzext.vf2");
  // vsra.vi at SEW=64 with uimm 31 (not sign-extended): shift by 31
  set_elem(m, 8, 0, 8, 0x8000000000000000ULL);
  m.execute(mk(opv(0x29, 1, 8, 31, IVI, 4), snap(3, 0, 1)));
  check_eq<uint64_t>(elem(m, 4, 0, 8), 0xffffffff00000000ULL, "vsra.vi uimm");
  // vmacc.vx at SEW=32: vd = x * vs2 + vd
  set_elem(m, 8, 0, 4, 7);
  set_elem(m, 4, 0, 4, 100);
  m.execute(mk(opv(0x2d, 1, 8, 1, MVX, 4), snap(2, 0, 1), 3));
  check_eq<uint64_t>(elem(m, 4, 0, 4), 121, "vmacc.vx");
  // vmadd.vv: vd = vs1 * vd + vs2
  set_elem(m, 9, 0, 4, 5);
  m.execute(mk(opv(0x29, 1, 8, 9, MVV, 4), snap(2, 0, 1)));
  check_eq<uint64_t>(elem(m, 4, 0, 4), 5 * 121 + 7, "vmadd.vv");
}

// ------------------------------------------------------------------------------------------
// Mask and permute instructions (sections 15 and 16)
// ------------------------------------------------------------------------------------------
void test_mask_perm() {
  Model m(hub());
  // v2 = 0b0101_1000 (bits 3, 4, 6); vl=8
  set_elem(m, 2, 0, 1, 0x58);
  const Result& cp = m.execute(mk(opv(0x10, 1, 2, 0x10, MVV, 1), snap(0, 0, 8)));
  check(cp.xres_valid && cp.xres == 3, "vcpop.m");
  const Result& fi = m.execute(mk(opv(0x10, 1, 2, 0x11, MVV, 1), snap(0, 0, 8)));
  check(fi.xres_valid && fi.xres == 3, "vfirst.m");
  const Result& fn = m.execute(mk(opv(0x10, 1, 2, 0x11, MVV, 1), snap(0, 0, 3)));
  check(fn.xres == ~0ULL, "vfirst.m none -> -1");
  // vmsbf: bits before the first set bit (3): 0b0000_0111; vmsif: 0b0000_1111; vmsof: bit 3
  // (section 15.4 to 15.6); tail bits 8.. are ones
  m.execute(mk(opv(0x14, 1, 2, 0x01, MVV, 4), snap(0, 0, 8)));
  check_eq<uint64_t>(elem(m, 4, 0, 1), 0x07, "vmsbf.m");
  m.execute(mk(opv(0x14, 1, 2, 0x03, MVV, 5), snap(0, 0, 8)));
  check_eq<uint64_t>(elem(m, 5, 0, 1), 0x0f, "vmsif.m");
  m.execute(mk(opv(0x14, 1, 2, 0x02, MVV, 6), snap(0, 0, 8)));
  check_eq<uint64_t>(elem(m, 6, 0, 1), 0x08, "vmsof.m");
  check_eq<uint64_t>(elem(m, 6, 1, 1), 0xff, "vmsof.m tail ones");
  // viota.m at SEW=8: prefix counts of bits 3,4,6: {0,0,0,0,1,2,2,3}
  m.execute(mk(opv(0x14, 1, 2, 0x10, MVV, 8), snap(0, 0, 8)));
  const uint8_t io[8] = {0, 0, 0, 0, 1, 2, 2, 3};
  for (unsigned i = 0; i < 8; i++)
    check_eq<uint64_t>(elem(m, 8, i, 1), io[i], "viota.m " + std::to_string(i));
  // vid.v
  m.execute(mk(opv(0x14, 1, 0, 0x11, MVV, 9), snap(1, 0, 8)));
  check_eq<uint64_t>(elem(m, 9, 7, 2), 7, "vid.v");
  // vmv.x.s sign-extends SEW=16 element 0 (section 16.1)
  set_elem(m, 10, 0, 2, 0x8001);
  const Result& mx = m.execute(mk(opv(0x10, 1, 10, 0, MVV, 1), snap(1, 0, 0)));
  check(mx.xres_valid && mx.xres == 0xffffffffffff8001ULL, "vmv.x.s sign extension");
  // vslideup.vi by 2: elements 0,1 unchanged (section 16.3.1)
  fill_reg(m, 12, 0xee);
  for (unsigned i = 0; i < 8; i++) set_elem(m, 10, i, 1, 0x20 + i);
  m.execute(mk(opv(0x0e, 1, 10, 2, IVI, 12), snap(0, 0, 6)));
  check_eq<uint64_t>(elem(m, 12, 1, 1), 0xee, "vslideup keeps low elements");
  check_eq<uint64_t>(elem(m, 12, 2, 1), 0x20, "vslideup element 2");
  check_eq<uint64_t>(elem(m, 12, 5, 1), 0x23, "vslideup element 5");
  // vslidedown.vx past VLMAX reads zero (section 16.3.2): VLMAX = 16 at SEW=8
  m.execute(mk(opv(0x0f, 1, 10, 1, IVX, 13), snap(0, 0, 4), 14));
  check_eq<uint64_t>(elem(m, 13, 1, 1), 0x00 + elem(m, 10, 15, 1), "vslidedown 14+1");
  check_eq<uint64_t>(elem(m, 13, 2, 1), 0, "vslidedown past VLMAX");
  // vrgather.vx with index >= VLMAX gives 0 (section 16.4)
  m.execute(mk(opv(0x0c, 1, 10, 1, IVX, 14), snap(0, 0, 2), 100));
  check_eq<uint64_t>(elem(m, 14, 0, 1), 0, "vrgather index out of range");
  // vcompress.vm (section 16.5): pack elements 3, 4, 6 of v10
  fill_reg(m, 15, 0x99);
  m.execute(mk(opv(0x17, 1, 10, 2, MVV, 15), snap(0, 0, 8)));
  check_eq<uint64_t>(elem(m, 15, 0, 1), 0x23, "vcompress 0");
  check_eq<uint64_t>(elem(m, 15, 2, 1), 0x26, "vcompress 2");
  check_eq<uint64_t>(elem(m, 15, 3, 1), 0x99, "vcompress leftover undisturbed (vta=0)");
  // vredsum.vs at SEW=8, masked by v0 = 0b0000_0101: 0x20 + 0x22 + vs1[0] = 0x10
  set_elem(m, 0, 0, 1, 0x05);
  set_elem(m, 16, 0, 1, 0x10);
  m.execute(mk(opv(0x00, 0, 10, 16, MVV, 17), snap(0, 0, 8)));
  check_eq<uint64_t>(elem(m, 17, 0, 1), 0x52, "vredsum masked");
  // reductions with vstart != 0 are illegal (section 14)
  const Result& rs = m.execute(mk(opv(0x00, 1, 10, 16, MVV, 17), snap(0, 0, 8, 1)));
  check(rs.trap && rs.cause == CAUSE_ILLEGAL_INSN, "vredsum vstart != 0");
}

// ------------------------------------------------------------------------------------------
// Loads, stores, traps (section 7, and the project's precise trap rule)
// ------------------------------------------------------------------------------------------
void test_mem() {
  {
    // unit-stride store and load at Edge-DSP
    Model m(edge());
    for (unsigned i = 0; i < 16; i++) set_elem(m, 8, i, 4, 0x1000 + i);
    const Result& s = m.execute(mk(vmem(true, 0, 0, 1, 0, W32, 8), snap(2, 0, 16), 0x2000));
    check(!s.trap && s.writes.empty(), "vse32 no trap, no VRF write");
    check_eq<uint64_t>(m.mem_read64(0x2000), 0x0000100100001000ULL, "vse32 memory");
    check_eq<uint64_t>(m.mem_read8(0x2040), 0, "vse32 stops at vl");
    m.execute(mk(vmem(false, 0, 0, 1, 0, W32, 4), snap(2, 0, 16), 0x2000));
    check_eq<uint64_t>(elem(m, 4, 15, 4), 0x100f, "vle32 element 15");
  }
  {
    // strided load with negative stride: element i at base - 8*i
    Model m(hub());
    for (unsigned i = 0; i < 4; i++) m.mem_write64(0x3000 - 8 * i, 0x100 + i);
    m.execute(mk(vmem(false, 0, 2, 1, 11, W64, 4), snap(3, 0, 2), 0x3000, (uint64_t)-8));
    check_eq<uint64_t>(elem(m, 4, 1, 8), 0x101, "vlse64 negative stride");
    // indexed load (vluxei8) at SEW=16: offsets {6, 0}
    set_elem(m, 9, 0, 1, 6);
    set_elem(m, 9, 1, 1, 0);
    m.mem_write64(0x4000, 0x4444333322221111ULL);
    m.execute(mk(vmem(false, 0, 1, 1, 9, W8, 5), snap(1, 0, 2), 0x4000));
    check_eq<uint64_t>(elem(m, 5, 0, 2), 0x4444, "vluxei8 element 0");
    check_eq<uint64_t>(elem(m, 5, 1, 2), 0x1111, "vluxei8 element 1");
  }
  {
    // fault-only-first (section 7.7): vl=8 at e32 from 0x0ff4: elements 3.. in page 0x1000
    Model m(edge());
    m.set_page_fault(0x1000, FAULT_PAGE, FAULT_NONE);
    for (unsigned i = 0; i < 3; i++) m.mem_write64(0x0ff4 + 4 * i, 0xa0 + i);
    fill_reg(m, 4, 0x33);
    const Result& r =
        m.execute(mk(vmem(false, 0, 0, 1, 0x10, W32, 4), snap(2, 0, 8, 0, true), 0x0ff4));
    check(!r.trap && r.vl_trimmed && r.new_vl == 3, "vle32ff trims vl to 3");
    check_eq<uint64_t>(elem(m, 4, 2, 4), 0xa2, "vle32ff element 2 loaded");
    check_eq<uint64_t>(elem(m, 4, 3, 4), 0xffffffffULL, "vle32ff tail (vta=1) after trim");
    // element 0 faulting traps
    const Result& r0 =
        m.execute(mk(vmem(false, 0, 0, 1, 0x10, W32, 4), snap(2, 0, 8), 0x1000));
    check(r0.trap && r0.cause == CAUSE_LOAD_PAGE_FAULT && r0.tval == 0x1000 && r0.elem == 0,
          "vle32ff element 0 traps");
    check(r0.writes.empty(), "vle32ff trap writes nothing");
  }
  {
    // partial load: fault at element 5 of vle32, vl=16, vta=1: elements 0..4 written, 5..
    // keep old values (no tail agnostic), only EG 0 written (8 elements per EG)
    Model m(edge());
    m.set_page_fault(0x5000, FAULT_ACCESS, FAULT_NONE);
    for (unsigned i = 0; i < 5; i++) m.mem_write64(0x4fec + 4 * i, 0xb0 + i);
    fill_reg(m, 6, 0x44);
    const Result& r =
        m.execute(mk(vmem(false, 0, 0, 1, 0, W32, 6), snap(2, 0, 16, 0, true), 0x4fec));
    check(r.trap && r.partial && r.elem == 5 && r.cause == CAUSE_LOAD_ACCESS &&
              r.tval == 0x5000,
          "partial load trap at element 5");
    check_eq<uint64_t>(elem(m, 6, 4, 4), 0xb4, "partial load element 4");
    check_eq<uint64_t>(elem(m, 6, 5, 4), 0x44444444ULL, "partial load element 5 unchanged");
    check_eq<uint64_t>(elem(m, 6, 15, 4), 0x44444444ULL, "partial load tail unchanged");
    check(r.writes.size() == 1, "partial load writes only EG 0");
    // restart with vstart = 5 after clearing the fault
    m.set_page_fault(0x5000, FAULT_NONE, FAULT_NONE);
    const Result& r2 =
        m.execute(mk(vmem(false, 0, 0, 1, 0, W32, 6), snap(2, 0, 16, 5, true), 0x4fec));
    check(!r2.trap && r2.writes.size() == 2, "restart writes EG 0 and EG 1");
    check_eq<uint64_t>(elem(m, 6, 4, 4), 0xb4, "restart keeps prestart element");
  }
  {
    // partial store: store page fault at element 3
    Model m(hub());
    m.set_page_fault(0x7000, FAULT_NONE, FAULT_PAGE);
    for (unsigned i = 0; i < 4; i++) set_elem(m, 8, i, 4, 0xc0 + i);
    const Result& r = m.execute(mk(vmem(true, 0, 0, 1, 0, W32, 8), snap(2, 0, 4), 0x6ff4));
    check(r.trap && r.partial && r.elem == 3 && r.cause == CAUSE_STORE_PAGE_FAULT,
          "partial store trap");
    check_eq<uint64_t>(m.mem_read8(0x6ffc), 0xc2, "partial store element 2 written");
    check_eq<uint64_t>(m.mem_read8(0x7000), 0, "partial store element 3 not written");
  }
  {
    // misaligned element address
    Model m(hub());
    const Result& r = m.execute(mk(vmem(false, 0, 0, 1, 0, W32, 4), snap(2, 0, 4), 0x1002));
    check(r.trap && r.cause == CAUSE_LOAD_MISALIGNED && r.tval == 0x1002 && r.elem == 0,
          "misaligned load");
    // masked-off elements do not fault: v0 = 0b10, element 0 at faulting page inactive
    m.set_page_fault(0x9000, FAULT_PAGE, FAULT_PAGE);
    set_elem(m, 0, 0, 1, 0x02);
    set_elem(m, 9, 0, 8, 0x0);
    set_elem(m, 9, 1, 8, 0x1000);  // element 1 at 0xa000
    const Result& r2 = m.execute(mk(vmem(false, 0, 3, 0, 9, W64, 4), snap(3, 0, 2), 0x9000));
    check(!r2.trap, "masked-off element does not fault");
  }
  {
    // whole-register load vl2r.v, legal with vill (section 7.9), and mask load vlm.v
    Model m(hub());
    for (unsigned i = 0; i < 4; i++) m.mem_write64(0x8000 + 8 * i, 0x1111111111111111ULL * i);
    Snapshot s = snap(0, 0, 0);
    s.vtype.vill = true;
    const Result& r = m.execute(mk(vmem(false, 1, 0, 1, 8, W8, 2), s, 0x8000));
    check(!r.trap && r.writes.size() == 2, "vl2r.v with vill");
    check_eq<uint64_t>(m.vreg_word(3, 0, 1), 0x3333333333333333ULL, "vl2r.v v3 lane 1");
    // vlm.v with vl=12: evl = 2 bytes; tail bytes of the EG are ones
    fill_reg(m, 7, 0x00);
    m.execute(mk(vmem(false, 0, 0, 1, 11, W8, 7), snap(0, 0, 12), 0x8008));
    check_eq<uint64_t>(m.vreg_word(7, 0, 0), 0xffffffffffff1111ULL, "vlm.v tail agnostic");
    // vlm.v has no segment form (nf != 0 is reserved)
    const Result& sg = m.execute(mk(vmem(false, 1, 0, 1, 11, W8, 4), snap(0, 0, 4), 0x8000));
    check(sg.trap && sg.cause == CAUSE_ILLEGAL_INSN, "vlm.v with nf != 0 illegal");
  }
  {
    // bus error (Sensor-Hub: 16-byte beats): an error at 0xa01f makes the whole beat
    // 0xa010..0xa01f read as zero; the beat 0xa000..0xa00f is not affected
    Model m(hub());
    m.mem_write64(0xa008, 0x0807060504030201ULL);
    m.mem_write64(0xa010, 0x1817161514131211ULL);
    m.add_bus_error(0xa01f, 0xa01f, RESP_SLVERR);
    const Result& r = m.execute(mk(vmem(false, 0, 0, 1, 0, W64, 4), snap(3, 0, 2), 0xa008));
    check(!r.trap && r.bus_error && !r.bus_error_write && r.bus_error_resp == RESP_SLVERR &&
              r.bus_error_addr == 0xa010,
          "bus error reported, instruction completes");
    check_eq<uint64_t>(elem(m, 4, 0, 8), 0x0807060504030201ULL, "element outside errored beat");
    check_eq<uint64_t>(elem(m, 4, 1, 8), 0, "element in errored beat reads zero");
    // an errored write is reported with its first errored element's address (the element at
    // 0xa018, whose byte 0xa01f is errored) and the byte in the error range is not written
    set_elem(m, 4, 0, 8, 0x8877665544332211ULL);
    const Result& w = m.execute(mk(vmem(true, 0, 0, 1, 0, W64, 4), snap(3, 0, 1), 0xa018));
    check(w.bus_error && w.bus_error_write && w.bus_error_addr == 0xa018,
          "errored write reported");
    check_eq<uint64_t>(m.mem_read64(0xa018), 0x0077665544332211ULL, "errored byte not written");
  }
  {
    // translation map: VA page 0x10000 maps to PA page 0x20000
    Model m(hub());
    m.map_page(0x10000, 0x20000);
    m.mem_write64(0x20008, 0x77);
    m.execute(mk(vmem(false, 0, 0, 1, 0, W64, 4), snap(3, 0, 2), 0x10000));
    check_eq<uint64_t>(elem(m, 4, 1, 8), 0x77, "load through page map");
  }
}

// ------------------------------------------------------------------------------------------
// Illegal encodings and decode shapes (sections 3.4, 5.2, 5.3, 7.3, 11.2, 16.6)
// ------------------------------------------------------------------------------------------
// ------------------------------------------------------------------------------------------
// Segment accesses, section 7.8: field f of segment i at the segment address + f * EEW bytes,
// in register group vd + f * EMUL; vstart, trap element and trimmed vl count segments.
// ------------------------------------------------------------------------------------------
void test_segment() {
  {
    // vlseg2e32.v, VLEN 128, SEW 32, LMUL 1, vl 4: word w of memory holds 0x100 + w
    Model m(hub());
    for (unsigned w = 0; w < 8; w += 2)
      m.mem_write64(0x8000 + 4 * w, ((uint64_t)(0x101 + w) << 32) | (0x100 + w));
    const Result& r = m.execute(mk(vmem(false, 1, 0, 1, 0, W32, 4), snap(2, 0, 4), 0x8000));
    check(!r.trap, "vlseg2e32 no trap");
    for (unsigned i = 0; i < 4; i++) {
      check_eq<uint64_t>(elem(m, 4, i, 4), 0x100 + 2 * i, "vlseg2e32 field 0 in v4");
      check_eq<uint64_t>(elem(m, 5, i, 4), 0x101 + 2 * i, "vlseg2e32 field 1 in v5");
    }
  }
  {
    // vsseg3e8.v, LMUL 1, vl 5: bytes r, g, b of pixel i from v8, v9, v10
    Model m(hub());
    for (unsigned i = 0; i < 16; i++) {
      set_elem(m, 8, i, 1, 0x10 + i);
      set_elem(m, 9, i, 1, 0x40 + i);
      set_elem(m, 10, i, 1, 0x80 + i);
    }
    const Result& r = m.execute(mk(vmem(true, 2, 0, 1, 0, W8, 8), snap(0, 0, 5), 0x6000));
    check(!r.trap && r.writes.empty(), "vsseg3e8 no trap, no VRF write");
    for (unsigned i = 0; i < 5; i++) {
      check_eq<uint64_t>(m.mem_read8(0x6000 + 3 * i), 0x10 + i, "vsseg3e8 field 0");
      check_eq<uint64_t>(m.mem_read8(0x6001 + 3 * i), 0x40 + i, "vsseg3e8 field 1");
      check_eq<uint64_t>(m.mem_read8(0x6002 + 3 * i), 0x80 + i, "vsseg3e8 field 2");
    }
    check_eq<uint64_t>(m.mem_read8(0x600f), 0, "vsseg3e8 stops after segment vl-1");
  }
  {
    // vlseg2e16.v at LMUL 2 (Edge-DSP): field 1 lands in the group v6..v7
    Model m(edge());
    for (unsigned i = 0; i < 64; i++) {
      m.mem_write8(0x4000 + 4 * i, (uint8_t)i);
      m.mem_write8(0x4001 + 4 * i, 0x00);
      m.mem_write8(0x4002 + 4 * i, (uint8_t)(0x80 + i));
      m.mem_write8(0x4003 + 4 * i, 0x01);
    }
    m.execute(mk(vmem(false, 1, 0, 1, 0, W16, 4), snap(1, 1, 64), 0x4000));
    check_eq<uint64_t>(elem(m, 4, 63, 2), 63, "vlseg2e16 LMUL 2 field 0 element 63");
    check_eq<uint64_t>(elem(m, 6, 40, 2), 0x0180 + 40, "vlseg2e16 LMUL 2 field 1 in v6 group");
  }
  {
    // strided vlsseg2e32.v, stride 16 B, and indexed vluxseg2e32.v with byte offsets in v12
    Model m(hub());
    for (unsigned w = 0; w < 16; w++) m.mem_write8(0x5000 + 4 * w, (uint8_t)(0x20 + w));
    m.execute(mk(vmem(false, 1, 2, 1, 11, W32, 4), snap(2, 0, 3), 0x5000, 16));
    check_eq<uint64_t>(elem(m, 4, 2, 4) & 0xff, 0x28, "vlsseg2e32 field 0 of segment 2");
    check_eq<uint64_t>(elem(m, 5, 2, 4) & 0xff, 0x29, "vlsseg2e32 field 1 of segment 2");
    set_elem(m, 12, 0, 4, 0x20);
    set_elem(m, 12, 1, 4, 0x04);
    m.execute(mk(vmem(false, 1, 1, 1, 12, W32, 6), snap(2, 0, 2), 0x5000));
    check_eq<uint64_t>(elem(m, 6, 0, 4) & 0xff, 0x28, "vluxseg2e32 field 0 of segment 0");
    check_eq<uint64_t>(elem(m, 7, 0, 4) & 0xff, 0x29, "vluxseg2e32 field 1 of segment 0");
    check_eq<uint64_t>(elem(m, 7, 1, 4) & 0xff, 0x22, "vluxseg2e32 field 1 of segment 1");
  }
  {
    // a page fault in field 1 of segment 1: trap at segment 1, segment 0 written, nothing of
    // segment 1 (field 0 included) or later changes
    Model m(hub());
    m.set_page_fault(0x9000, FAULT_PAGE, FAULT_PAGE);
    m.mem_write64(0x8ff0, 0x0000000200000001ULL);
    m.mem_write64(0x8ff8, 0x0000000400000003ULL);
    fill_reg(m, 4, 0x55);
    fill_reg(m, 5, 0x55);
    const Result& r = m.execute(mk(vmem(false, 1, 0, 1, 0, W32, 4), snap(2, 0, 4), 0x8ff4));
    check(r.trap && r.cause == CAUSE_LOAD_PAGE_FAULT && r.elem == 1 && r.partial &&
              r.tval == 0x9000,
          "vlseg2e32 fault in segment 1 field 1");
    check_eq<uint64_t>(elem(m, 4, 0, 4), 2, "segment 0 field 0 written");
    check_eq<uint64_t>(elem(m, 5, 0, 4), 3, "segment 0 field 1 written");
    check_eq<uint64_t>(elem(m, 4, 1, 4), 0x55555555, "segment 1 field 0 not written");
    check_eq<uint64_t>(elem(m, 5, 3, 4), 0x55555555, "tail of field 1 not written");
    // the same as fault-only-first: vl trimmed to 1 segment, no trap
    const Result& f = m.execute(mk(vmem(false, 1, 0, 1, 0x10, W32, 8), snap(2, 0, 4), 0x8ff4));
    check(!f.trap && f.vl_trimmed && f.new_vl == 1, "vlseg2e32ff trims vl to 1 segment");
    // restart with vstart = 1 after the fault is repaired: segments 1..3 only
    m.set_page_fault(0x9000, FAULT_NONE, FAULT_NONE);
    m.mem_write64(0x9000, 0x0000000600000005ULL);
    m.mem_write64(0x9008, 0x0000000800000007ULL);
    m.execute(mk(vmem(false, 1, 0, 1, 0, W32, 4), snap(2, 0, 4, 1), 0x8ff4));
    check_eq<uint64_t>(elem(m, 4, 1, 4), 4, "restart: segment 1 field 0");
    check_eq<uint64_t>(elem(m, 5, 3, 4), 0, "restart: segment 3 field 1 (unwritten memory)");
    check_eq<uint64_t>(elem(m, 4, 3, 4), 8, "restart: segment 3 field 0");
  }
  {
    // legality: EMUL x NF <= 8, groups inside v0..v31, indexed segment load vs. index group
    Model m(hub());
    check(m.execute(mk(vmem(false, 2, 0, 1, 0, W32, 4), snap(2, 2, 4), 0x8000)).trap,
          "vlseg3e32 at LMUL 4 (EMUL x NF = 12) illegal");
    check(!m.execute(mk(vmem(false, 1, 0, 1, 0, W32, 8), snap(2, 2, 4), 0x8000)).trap,
          "vlseg2e32 at LMUL 4 (EMUL x NF = 8) legal");
    check(m.execute(mk(vmem(false, 3, 0, 1, 0, W32, 30), snap(2, 0, 4), 0x8000)).trap,
          "vlseg4e32 at v30 (past v31) illegal");
    check(!m.execute(mk(vmem(false, 7, 0, 1, 0, W8, 24), snap(0, 7, 2), 0x8000)).trap,
          "vlseg8e8 at fractional EMUL into v24..v31 legal");
    set_elem(m, 13, 0, 4, 0);
    set_elem(m, 13, 1, 4, 8);
    check(m.execute(mk(vmem(false, 1, 1, 1, 13, W32, 12), snap(2, 0, 2), 0x8000)).trap,
          "vluxseg2e32 with v13 (field 1) = index group illegal");
    check(!m.execute(mk(vmem(true, 1, 1, 1, 13, W32, 12), snap(2, 0, 2), 0x8000)).trap,
          "vsuxseg2e32 reading v13 as data and index legal");
    Model b(hub());
    b.set_built_classes(0x7fff);
    check(b.execute(mk(vmem(false, 1, 0, 1, 0, W32, 4), snap(2, 0, 4), 0x8000)).trap,
          "segment load illegal when the segment class is not built");
  }
}

void test_decode() {
  Model m(edge());
  auto illegal = [&](uint32_t bits, const Snapshot& s) { return !m.decode(bits, s).legal; };
  Snapshot vill = snap(0, 0, 4);
  vill.vtype.vill = true;
  check(illegal(opv(0x00, 1, 8, 9, IVV, 4), vill), "vill makes vadd illegal");
  check(!illegal(opv(0x27, 1, 8, 1, IVI, 2), vill), "vmv2r.v legal with vill");
  check(illegal(opv(0x27, 1, 8, 2, IVI, 2), snap(0, 0, 4)), "vmv3r.v reserved");
  check(illegal(opv(0x31, 1, 8, 16, MVV, 0), snap(0, 3, 4)), "vwadd at LMUL=8");
  check(illegal(opv(0x31, 1, 8, 9, MVV, 4), snap(3, 0, 4)), "vwadd at SEW=64");
  check(illegal(opv(0x00, 1, 9, 10, IVV, 4), snap(0, 1, 4)), "misaligned vs2 at LMUL=2");
  check(illegal(opv(0x00, 0, 8, 9, IVV, 0), snap(0, 0, 4)), "masked vd=v0");
  check(!illegal(opv(0x18, 0, 8, 9, IVV, 0), snap(0, 0, 4)), "masked compare into v0");
  // widening overlap: vwadd.vv v4 (v4,v5), vs2 = v5 (highest part) legal; vs2 = v4 illegal
  check(!illegal(opv(0x31, 1, 5, 8, MVV, 4), snap(0, 0, 4)), "widening overlap high part");
  check(illegal(opv(0x31, 1, 4, 8, MVV, 4), snap(0, 0, 4)), "widening overlap low part");
  // narrowing overlap: vnsrl.wi v4, v4 (lowest part) legal; v5, v4 illegal
  check(!illegal(opv(0x2c, 1, 4, 1, IVI, 4), snap(0, 0, 4)), "narrowing overlap low part");
  check(illegal(opv(0x2c, 1, 4, 1, IVI, 5), snap(0, 0, 4)), "narrowing overlap high part");
  check(illegal(opv(0x0e, 1, 4, 1, IVI, 4), snap(0, 0, 4)), "vslideup vd = vs2");
  check(illegal(opv(0x0c, 1, 8, 4, IVV, 4), snap(0, 0, 4)), "vrgather vd = vs1");
  check(illegal(opv(0x00, 1, 8, 9, FVV, 4), snap(1, 0, 4)), "vfadd at SEW=16");
  Snapshot badrm = snap(2, 0, 4);
  badrm.frm = 5;
  check(illegal(opv(0x00, 1, 8, 9, FVV, 4), badrm), "vfadd with reserved frm");
  check(!illegal(opv(0x08, 1, 8, 9, FVV, 4), badrm), "vfsgnj ignores frm");
  check(illegal(0x00007057u | (4u << 7), snap(0, 0, 4)), "vsetvli is illegal");
  // EMUL of a load out of range: vle64 at SEW=8, LMUL=2 gives EMUL=16
  check(illegal(vmem(false, 0, 0, 1, 0, W64, 8), snap(0, 1, 4)), "vle64 EMUL > 8");

  Decoded d = m.decode(opv(0x31, 1, 8, 10, MVV, 4), snap(1, 1, 4));  // vwadd.vv SEW16 LMUL2
  check(d.legal && d.unit == UNIT_ARITH0 && d.op == VALU_WADD, "vwadd unit/op");
  check(d.eew_vd == 2 && d.emul_vd == 2 && d.eew_vs2 == 1 && d.emul_vs2 == 1 &&
            d.src1 == SRC1_VREG,
        "vwadd shape");
  d = m.decode(opv(0x25, 1, 8, 1, MVX, 4), snap(2, 0, 4));  // vmul.vx
  check(d.legal && d.unit == UNIT_ARITH1 && d.src1 == SRC1_XREG, "vmul.vx unit");
  d = m.decode(opv(0x24, 1, 8, 9, FVV, 4), snap(2, 0, 4));  // vfmul
  check(d.legal && d.unit == UNIT_ARITH2 && d.fp, "vfmul unit");
  d = m.decode(opv(0x20, 1, 8, 9, FVV, 4), snap(2, 0, 4));  // vfdiv
  check(d.legal && d.unit == UNIT_ARITH1, "vfdiv in ARITH1");
  d = m.decode(opv(0x0f, 1, 8, 1, IVX, 4), snap(2, 0, 4));  // vslidedown
  check(d.legal && d.unit == UNIT_PERM && d.nonseq_vs2, "vslidedown unit");
  d = m.decode(opv(0x18, 1, 8, 9, IVV, 4), snap(2, 0, 4));  // vmseq
  check(d.legal && d.vd_mask && d.unit == UNIT_ARITH0, "vmseq mask destination");
  d = m.decode(vmem(false, 0, 1, 1, 8, W16, 4), snap(3, 1, 4));  // vluxei16 SEW64 LMUL2
  check(d.legal && d.unit == UNIT_LSU && d.eew_vd == 3 && d.emul_vd == 1 && d.eew_vs2 == 1 &&
            d.emul_vs2 == -1,
        "vluxei16 shape");
  d = m.decode(vmem(false, 3, 0, 1, 8, W32, 4), snap(0, 0, 0));  // vl4re32
  check(d.legal && d.evl == 4 * 512 / 32 && d.emul_vd == 2, "vl4re32 evl");
  // vl > VLMAX is illegal (decoder rule 1): VLMAX = 64 at SEW=8, LMUL=1, VLEN=512
  check(illegal(opv(0x00, 1, 8, 9, IVV, 4), snap(0, 0, 65)), "vl > VLMAX");
  // built-class set: with only ARITH0 and unit-stride accesses, vmul is illegal but RVV-legal
  m.set_built_classes((1u << CLASS_ARITH0) | (1u << CLASS_LD_UNIT) | (1u << CLASS_ST_UNIT));
  d = m.decode(opv(0x25, 1, 8, 9, MVV, 4), snap(2, 0, 4));
  check(!d.legal && d.rvv_legal && d.iclass == CLASS_ARITH1, "vmul not built");
  d = m.decode(vmem(false, 0, 2, 1, 3, W32, 4), snap(2, 0, 4));
  check(!d.legal && d.rvv_legal && d.iclass == CLASS_LD_STRIDED, "vlse not built");
  check(!illegal(opv(0x00, 1, 8, 9, IVV, 4), snap(0, 0, 4)), "vadd built");
  const Result& nb = m.execute(mk(opv(0x25, 1, 8, 9, MVV, 4), snap(2, 0, 4)));
  check(nb.trap && nb.cause == CAUSE_ILLEGAL_INSN && nb.writes.empty(), "unbuilt class traps");
}

// ------------------------------------------------------------------------------------------
// Floating point (section 13, IEEE 754 semantics with the RISC-V NaN rules)
// ------------------------------------------------------------------------------------------
// ------------------------------------------------------------------------------------------
// FP reduction orders (the permute specification, "Datapaths", FP reductions; section 14.3)
// ------------------------------------------------------------------------------------------
void test_fred_order() {
  // Sensor-Hub: one EG of four binary32 elements, lane 0 = {e0, e1}, lane 1 = {e2, e3}.
  // e = {1e8, 1, -1e8, 1}, vs1[0] = +0. Tree: lane step (e0 + e2, e1 + e3) = (0, 2), word
  // 0 + 2 = 2, root 0 + 2 = 2 (exact). Element order: 1e8 + 1 rounds to 1e8 (ulp 8), so
  // ((1e8 + 1) - 1e8) + 1 = 1 with NX.
  Model m(hub());
  const uint32_t e[4] = {0x4cbebc20, 0x3f800000, 0xccbebc20, 0x3f800000};
  for (unsigned i = 0; i < 4; i++) set_elem(m, 8, i, 4, e[i]);
  set_elem(m, 9, 0, 4, 0);
  const Result& u = m.execute(mk(opv(0x01, 1, 8, 9, FVV, 4), snap(2, 0, 4)));
  check_eq<uint64_t>(elem(m, 4, 0, 4), 0x40000000, "vfredusum tree order: 2.0");
  check_eq<uint64_t>(u.fflags, 0, "vfredusum tree order: exact, no flag");
  const Result& o = m.execute(mk(opv(0x03, 1, 8, 9, FVV, 5), snap(2, 0, 4)));
  check_eq<uint64_t>(elem(m, 5, 0, 4), 0x3f800000, "vfredosum element order: 1.0");
  check_eq<uint64_t>(o.fflags, 0x01, "vfredosum element order: NX");
  // Masked-off e1 and e3 (v0 = 0b0101) become -0.0: tree (1e8 + -1e8) + (-0 + -0) = +0,
  // root +0 + +0 = +0.
  set_elem(m, 0, 0, 1, 0x05);
  m.execute(mk(opv(0x01, 0, 8, 9, FVV, 6), snap(2, 0, 4)));
  check_eq<uint64_t>(elem(m, 6, 0, 4), 0x00000000, "vfredusum masked: identities -0.0");
  // vl = 3: e3 is tail and becomes the identity: (1e8 + -1e8) = 0, (1 + -0) = 1, word 1,
  // root 1.
  m.execute(mk(opv(0x01, 1, 8, 9, FVV, 7), snap(2, 0, 3)));
  check_eq<uint64_t>(elem(m, 7, 0, 4), 0x3f800000, "vfredusum vl=3: tail identity");
}

void test_fp() {
  Model m(hub());
  Snapshot s32 = snap(2, 0, 4);
  // vfadd.vv f32: 1.0 + 2.0 = 3.0; 0x3f800001 + 0x33800000 (2^-24): tie -> even 0x3f800002 in
  // RNE? 1+2^-23 + 2^-24 is halfway between 1+2^-23 and 1+2^-22: even is 1+2^-22
  set_elem(m, 8, 0, 4, 0x3f800000);
  set_elem(m, 9, 0, 4, 0x40000000);
  set_elem(m, 8, 1, 4, 0x3f800001);
  set_elem(m, 9, 1, 4, 0x33800000);
  set_elem(m, 8, 2, 4, 0x7f800001);  // sNaN
  set_elem(m, 9, 2, 4, 0x3f800000);
  set_elem(m, 8, 3, 4, 0x7f7fffff);  // max finite + max finite overflows
  set_elem(m, 9, 3, 4, 0x7f7fffff);
  const Result& r = m.execute(mk(opv(0x00, 1, 8, 9, FVV, 4), s32));
  check_eq<uint64_t>(elem(m, 4, 0, 4), 0x40400000, "vfadd 1+2");
  check_eq<uint64_t>(elem(m, 4, 1, 4), 0x3f800002, "vfadd tie to even");
  check_eq<uint64_t>(elem(m, 4, 2, 4), 0x7fc00000, "vfadd sNaN -> canonical NaN");
  check_eq<uint64_t>(elem(m, 4, 3, 4), 0x7f800000, "vfadd overflow -> inf (RNE)");
  check_eq<uint64_t>(r.fflags, 0x15, "vfadd flags NV|OF|NX");
  // RTZ overflow gives max finite
  Snapshot rtz = s32;
  rtz.frm = 1;
  set_elem(m, 8, 0, 4, 0x7f7fffff);
  set_elem(m, 9, 0, 4, 0x7f7fffff);
  m.execute(mk(opv(0x00, 1, 8, 9, FVV, 5), snap(2, 0, 1)));
  m.execute(mk(opv(0x00, 1, 8, 9, FVV, 5), rtz));
  check_eq<uint64_t>(elem(m, 5, 0, 4), 0x7f7fffff, "vfadd overflow RTZ -> max finite");
  // vfdiv by zero: DZ and inf
  set_elem(m, 8, 0, 4, 0x3f800000);
  set_elem(m, 9, 0, 4, 0x80000000);
  const Result& dz = m.execute(mk(opv(0x20, 1, 8, 9, FVV, 6), snap(2, 0, 1)));
  check_eq<uint64_t>(elem(m, 6, 0, 4), 0xff800000, "vfdiv 1/-0 = -inf");
  check_eq<uint64_t>(dz.fflags, 0x08, "vfdiv DZ");
  // vfcvt.x.f.v of 2.5: RNE 2, RMM 3, RUP 3, RDN 2; -2.5 RDN -3
  set_elem(m, 8, 0, 4, 0x40200000);
  set_elem(m, 8, 1, 4, 0xc0200000);
  const int64_t cvt[5][2] = {{2, -2}, {2, -2}, {2, -3}, {3, -2}, {3, -3}};
  for (unsigned rm = 0; rm < 5; rm++) {
    Snapshot s = snap(2, 0, 2);
    s.frm = (uint8_t)rm;
    const Result& c = m.execute(mk(opv(0x12, 1, 8, 1, FVV, 7), s));
    check_eq<uint64_t>(elem(m, 7, 0, 4), (uint64_t)cvt[rm][0] & 0xffffffff,
                       "vfcvt.x.f 2.5 rm=" + std::to_string(rm));
    check_eq<uint64_t>(elem(m, 7, 1, 4), (uint64_t)cvt[rm][1] & 0xffffffff,
                       "vfcvt.x.f -2.5 rm=" + std::to_string(rm));
    check_eq<uint64_t>(c.fflags, 0x01, "vfcvt.x.f inexact");
  }
  // vfcvt.xu.f of -1.0: invalid, 0
  set_elem(m, 8, 0, 4, 0xbf800000);
  const Result& cu = m.execute(mk(opv(0x12, 1, 8, 0, FVV, 7), snap(2, 0, 1)));
  check(elem(m, 7, 0, 4) == 0 && cu.fflags == 0x10, "vfcvt.xu.f -1 invalid");
  // vfmin.vv: quiet NaN and number -> number; -0 and +0 -> -0
  set_elem(m, 8, 0, 4, 0x7fc00000);
  set_elem(m, 9, 0, 4, 0x3f800000);
  set_elem(m, 8, 1, 4, 0x00000000);
  set_elem(m, 9, 1, 4, 0x80000000);
  const Result& mn = m.execute(mk(opv(0x04, 1, 8, 9, FVV, 10), snap(2, 0, 2)));
  check_eq<uint64_t>(elem(m, 10, 0, 4), 0x3f800000, "vfmin NaN and number");
  check_eq<uint64_t>(elem(m, 10, 1, 4), 0x80000000, "vfmin -0 < +0");
  check_eq<uint64_t>(mn.fflags, 0, "vfmin qNaN no flag");
  // f64: 0.1 + 0.2 = 0x3fd3333333333334 (RNE)
  set_elem(m, 8, 0, 8, 0x3fb999999999999aULL);
  set_elem(m, 9, 0, 8, 0x3fc999999999999aULL);
  m.execute(mk(opv(0x00, 1, 8, 9, FVV, 11), snap(3, 0, 1)));
  check_eq<uint64_t>(elem(m, 11, 0, 8), 0x3fd3333333333334ULL, "vfadd f64 0.1+0.2");
  // vfmacc.vf f32: vd = f * vs2 + vd = 2 * 3 + 1 = 7; NaN-boxed scalar
  set_elem(m, 8, 0, 4, 0x40400000);
  set_elem(m, 12, 0, 4, 0x3f800000);
  m.execute(mk(opv(0x2c, 1, 8, 1, FVF, 12), snap(2, 0, 1), 0xffffffff40000000ULL));
  check_eq<uint64_t>(elem(m, 12, 0, 4), 0x40e00000, "vfmacc.vf");
  // scalar operand not NaN-boxed is the canonical NaN
  m.execute(mk(opv(0x17, 1, 0, 1, FVF, 13), snap(2, 0, 1), 0x0000000040000000ULL));
  check_eq<uint64_t>(elem(m, 13, 0, 4), 0x7fc00000, "vfmv.v.f unboxed NaN");
  // subnormal result with underflow: 2^-126 * 0.5 = 2^-127 exact: no UF (exact)
  set_elem(m, 8, 0, 4, 0x00800000);
  set_elem(m, 9, 0, 4, 0x3f000000);
  const Result& uf = m.execute(mk(opv(0x24, 1, 8, 9, FVV, 14), snap(2, 0, 1)));
  check(elem(m, 14, 0, 4) == 0x00400000 && uf.fflags == 0, "vfmul exact subnormal");
  // 0x00800001 * 0.5 = inexact subnormal: UF|NX, rounds to even 0x00400000
  set_elem(m, 8, 0, 4, 0x00800001);
  const Result& uf2 = m.execute(mk(opv(0x24, 1, 8, 9, FVV, 14), snap(2, 0, 1)));
  check(elem(m, 14, 0, 4) == 0x00400000 && uf2.fflags == 0x03, "vfmul inexact subnormal");
  // vfsqrt of 4.0 = 2.0; of -1 = NaN with NV
  set_elem(m, 8, 0, 4, 0x40800000);
  set_elem(m, 8, 1, 4, 0xbf800000);
  const Result& sq = m.execute(mk(opv(0x13, 1, 8, 0, FVV, 15), snap(2, 0, 2)));
  check(elem(m, 15, 0, 4) == 0x40000000 && elem(m, 15, 1, 4) == 0x7fc00000 &&
            sq.fflags == 0x10,
        "vfsqrt");
  // vfclass: +inf is bit 7, -0 bit 3
  set_elem(m, 8, 0, 4, 0x7f800000);
  set_elem(m, 8, 1, 4, 0x80000000);
  m.execute(mk(opv(0x13, 1, 8, 0x10, FVV, 16), snap(2, 0, 2)));
  check(elem(m, 16, 0, 4) == 0x80 && elem(m, 16, 1, 4) == 0x08, "vfclass");
  // vfrec7 of 1.0: table entry 127 -> 0x3f7f0000 (section 13.9 table: in 0 -> out 127)
  set_elem(m, 8, 0, 4, 0x3f800000);
  m.execute(mk(opv(0x13, 1, 8, 0x05, FVV, 17), snap(2, 0, 1)));
  check_eq<uint64_t>(elem(m, 17, 0, 4), 0x3f7f0000, "vfrec7 1.0");
  // vfrsqrt7 of 0.5: even exponent, significand 0: table entry 52 (section 13.10 table),
  // exponent (3 * 127 - 1 - 126) / 2 = 127 -> 1 + 52/128 = 0x3fb40000
  set_elem(m, 8, 1, 4, 0x3f000000);
  m.execute(mk(opv(0x13, 1, 8, 0x04, FVV, 18), snap(2, 0, 2)));
  check_eq<uint64_t>(elem(m, 18, 1, 4), 0x3fb40000, "vfrsqrt7 0.5");
  // vfmv.f.s at SEW=32 is NaN-boxed
  const Result& fs = m.execute(mk(opv(0x10, 1, 8, 0, FVV, 1), snap(2, 0, 1)));
  check(fs.xres_valid && fs.xres == 0xffffffff3f800000ULL, "vfmv.f.s NaN-boxing");
  // vmflt with NaN is signalling: NV
  set_elem(m, 8, 0, 4, 0x7fc00000);
  const Result& lt = m.execute(mk(opv(0x1b, 1, 8, 9, FVV, 19), snap(2, 0, 1)));
  check_eq<uint64_t>(lt.fflags, 0x10, "vmflt NaN invalid");
  const Result& eq = m.execute(mk(opv(0x18, 1, 8, 9, FVV, 19), snap(2, 0, 1)));
  check_eq<uint64_t>(eq.fflags, 0x00, "vmfeq qNaN quiet");
}

// Runs every check; returns the number of failed checks.
int run_all() {
  test_vxrm();
  test_nclip();
  test_carry();
  test_policies();
  test_int();
  test_mask_perm();
  test_mem();
  test_segment();
  test_decode();
  test_fp();
  test_fred_order();
  std::printf("model self-test: %d checks, %d failed\n", g_checks, g_fail);
  return g_fail;
}

}  // namespace

#ifdef PIP_MODEL_DPI_TEST
// Called over DPI-C by the model_dpi bench, which prints the final line.
extern "C" int pip_model_selftest() { return run_all(); }
#else
int main() {
  const int fail = run_all();
  if (fail) {
    std::printf("TEST FAILED: %d checks failed\n", fail);
    return 1;
  }
  std::printf("TEST PASSED\n");
  return 0;
}
#endif
