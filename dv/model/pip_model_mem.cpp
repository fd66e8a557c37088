// pip_model_mem.cpp: vector loads and stores of the reference model.
//
// Semantics: RISC-V "V" Vector Extension 1.0, section 7 (unit-stride, strided, indexed, mask,
// whole-register, fault-only-first and segment accesses). Traps are precise at element k:
// elements [vstart, k) are accessed, nothing at or past k changes. A segment access moves NF
// fields per element (segment) i: field f at the segment's address + f * EEW bytes, in register
// group vd + f * EMUL (one register for a fractional EMUL); vstart, k and a trimmed vl count
// segments, and a fault in any field of segment k stops the access before segment k. Element
// addresses must be aligned to the element size (address-misaligned trap otherwise, checked
// before the page fault of the same element). Bus errors complete the instruction: errored read beats return zeros and
// errored write bytes are not written. The first errored element in element order (active
// body elements only) is reported, with the physical address of its first byte.
#include "pip_model_int.h"

namespace pip_model {

void Exec::run_mem() {
  const unsigned bits = in.bits;
  const bool st = d.mem_store;
  const unsigned mop = d.mem_mop;
  const unsigned umop = d.mem_umop;
  const bool whole = mop == 0 && umop == 0x08;
  const bool maskls = mop == 0 && umop == 0x0b;
  const bool ff = !st && mop == 0 && umop == 0x10;
  const bool indexed = mop == 1 || mop == 3;
  const unsigned width = (bits >> 12) & 7;
  const unsigned enc_eewb = width == 0 ? 1 : 1u << (width - 4);  // 5:2, 6:4, 7:8
  const unsigned eb = 1u << d.eew_vd;  // data element bytes (register and memory)
  const unsigned ixb = enc_eewb;       // index element bytes (indexed only)
  const unsigned nregs = d.emul_vd > 0 ? 1u << d.emul_vd : 1;
  const uint64_t evl = (whole || maskls) ? d.evl : vl;
  const bool masked = !d.vm;
  const uint64_t base = in.opa;
  const uint64_t stride = in.opb;

  // Segment accesses: NF fields per element; every other access has one field.
  const unsigned nfields = whole || maskls ? 1 : d.mem_nf + 1u;
  // Bytes from one segment to the next of a unit-stride access.
  const uint64_t seg_bytes = (uint64_t)nfields * eb;

  std::vector<Dest> t(st ? 0 : nfields);
  for (unsigned f = 0; f < t.size(); f++) {
    dest_init(t[f], d.vd + f * nregs, eb, nregs, vstart, evl);
    if (maskls) t[f].mask_tail_ones = true;  // vlm.v: always tail-agnostic (section 7.4)
  }

  uint64_t k = evl;  // first faulting element (segment)
  uint8_t cause = CAUSE_NONE;
  uint64_t tval = 0;
  for (uint64_t i = vstart; i < evl && cause == CAUSE_NONE; i++) {
    if (masked && !mbit(0, i)) continue;
    uint64_t seg;
    if (indexed) seg = base + vget(d.vs2, i, ixb);
    else if (mop == 2) seg = base + i * stride;
    else seg = base + i * seg_bytes;
    // Precise checks of every field of the segment before any of its fields is accessed:
    // alignment, then translation fault of the field's page.
    for (unsigned f = 0; f < nfields; f++) {
      const uint64_t addr = seg + (uint64_t)f * eb;
      if (addr % eb) {
        cause = st ? CAUSE_STORE_MISALIGNED : CAUSE_LOAD_MISALIGNED;
      } else {
        auto flt = m.faults.find(addr >> 12);
        const uint8_t kind = flt == m.faults.end() ? (uint8_t)FAULT_NONE
                             : st                  ? flt->second.second
                                                   : flt->second.first;
        if (kind == FAULT_PAGE) cause = st ? CAUSE_STORE_PAGE_FAULT : CAUSE_LOAD_PAGE_FAULT;
        else if (kind != FAULT_NONE) cause = st ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
      }
      if (cause != CAUSE_NONE) {
        k = i;
        tval = addr;
        break;
      }
    }
    if (cause != CAUSE_NONE) break;
    for (unsigned f = 0; f < nfields; f++) {
      const uint64_t addr = seg + (uint64_t)f * eb;
      const unsigned reg = d.vd + f * nregs;
      if (st) {
        const uint64_t v = vget(reg, i, eb);
        r.st_elem_pa.push_back(m.translate(addr));
        r.st_elem_bytes = eb;
        for (unsigned b = 0; b < eb; b++) {
          const uint64_t pa = m.translate(addr + b);
          const int e = m.bus_error_at(pa, false);
          if (e) {
            if (!r.bus_error) {
              r.bus_error = true;
              r.bus_error_write = true;
              r.bus_error_resp = (uint8_t)e;
              r.bus_error_addr = m.translate(addr);  // the errored element's first byte
            }
            continue;
          }
          memw.emplace_back(pa, (uint8_t)(v >> (8 * b)));
        }
      } else {
        uint64_t v = 0;
        for (unsigned b = 0; b < eb; b++) {
          const uint64_t pa = m.translate(addr + b);
          const int e = m.bus_error_at(pa, true);
          if (e) {
            if (!r.bus_error) {
              r.bus_error = true;
              r.bus_error_write = false;
              r.bus_error_resp = (uint8_t)e;
              r.bus_error_addr = m.translate(addr);  // the errored element's first byte
            }
            continue;  // byte of an errored beat reads as zero
          }
          v |= (uint64_t)m.rd8(pa) << (8 * b);
        }
        t[f].val[i] = v;
        t[f].st[i] = ES_RES;
      }
    }
  }

  if (cause != CAUSE_NONE) {
    if (ff && k > 0) {
      // Fault-only-first: no trap, vl trimmed to k; executes as if vl were k.
      r.vl_trimmed = true;
      r.new_vl = k;
      for (Dest& g : t) {
        for (uint64_t i = k; i < g.nel; i++) g.st[i] = ES_TAIL;
        g.hi = k;
      }
    } else {
      r.trap = true;
      r.cause = cause;
      r.tval = tval;
      r.elem = k;
      r.partial = k > vstart;
      for (Dest& g : t) {
        for (uint64_t i = k; i < g.nel; i++) g.st[i] = ES_OLD;
        g.hi = k;
      }
    }
  }
  for (const Dest& g : t) dest_commit(g);
}

}  // namespace pip_model
