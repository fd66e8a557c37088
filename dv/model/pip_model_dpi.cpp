// pip_model_dpi.cpp: DPI-C wrapper of the Pipit-VPU reference model.
//
// Flat C functions over the C++ API of pip_model.h, imported by dv/model/pip_model_dpi_pkg.sv.
// Models are addressed by a small integer handle. Every argument is a scalar (int,
// int unsigned, longint unsigned), so no open arrays cross the interface. Results are read
// back element by element with the instruction number returned by pip_model_execute; the
// number PIP_MODEL_PROBE (all ones) addresses the result of the last non-committing execute.
#include <cstdint>
#include <memory>
#include <vector>

#include "pip_model.h"

using pip_model::Decoded;
using pip_model::Model;
using pip_model::Result;

namespace {

constexpr unsigned long long PROBE = ~0ULL;

struct Slot {
  std::unique_ptr<Model> m;
  Decoded dec;
  const Result* probe = nullptr;
  std::vector<uint64_t> pages;
};

std::vector<Slot>& slots() {
  static std::vector<Slot> s;
  return s;
}

Model* get(int h) {
  if (h < 0 || (size_t)h >= slots().size()) return nullptr;
  return slots()[h].m.get();
}

const Result* res(int h, unsigned long long seq) {
  Model* m = get(h);
  if (!m) return nullptr;
  if (seq == PROBE) return slots()[h].probe;
  if (!m->has_result(seq)) return nullptr;
  return &m->result(seq);
}

pip_model::Snapshot snapshot(int vtype, unsigned long long vl, unsigned long long vstart,
                             int frm, int vxrm, int priv) {
  // vtype is the packed pip_pkg::pip_vtype_t: {vill, vma, vta, vsew[2:0], vlmul[2:0]}
  pip_model::Snapshot s;
  s.vtype.vill = (vtype >> 8) & 1;
  s.vtype.vma = (vtype >> 7) & 1;
  s.vtype.vta = (vtype >> 6) & 1;
  s.vtype.vsew = (vtype >> 3) & 7;
  s.vtype.vlmul = vtype & 7;
  s.vl = vl;
  s.vstart = vstart;
  s.frm = (uint8_t)frm;
  s.vxrm = (uint8_t)vxrm;
  s.priv = (uint8_t)priv;
  return s;
}

}  // namespace

extern "C" {

// ---- instances
int pip_model_new(int vlen, int lanes, int axi_bytes) {
  pip_model::Config c;
  c.vlen = (unsigned)vlen;
  c.lanes = (unsigned)lanes;
  c.axi_bytes = (unsigned)axi_bytes;
  Slot s;
  try {
    s.m.reset(new Model(c));
  } catch (...) {
    return -1;
  }
  slots().push_back(std::move(s));
  return (int)slots().size() - 1;
}

void pip_model_delete(int h) {
  if (get(h)) slots()[h].m.reset();
}

void pip_model_reset(int h) {
  if (Model* m = get(h)) m->reset();
}

void pip_model_set_built_classes(int h, int mask) {
  if (Model* m = get(h)) m->set_built_classes((uint32_t)mask);
}

// ---- vector register file
unsigned long long pip_model_vreg_word(int h, int reg, int eg, int lane) {
  Model* m = get(h);
  return m ? m->vreg_word(reg, eg, lane) : 0;
}

void pip_model_set_vreg_word(int h, int reg, int eg, int lane, unsigned long long v) {
  if (Model* m = get(h)) m->set_vreg_word(reg, eg, lane, v);
}

// ---- memory
int pip_model_mem_read8(int h, unsigned long long pa) {
  Model* m = get(h);
  return m ? m->mem_read8(pa) : 0;
}

void pip_model_mem_write8(int h, unsigned long long pa, int v) {
  if (Model* m = get(h)) m->mem_write8(pa, (uint8_t)v);
}

unsigned long long pip_model_mem_read64(int h, unsigned long long pa) {
  Model* m = get(h);
  return m ? m->mem_read64(pa) : 0;
}

void pip_model_mem_write64(int h, unsigned long long pa, unsigned long long v) {
  if (Model* m = get(h)) m->mem_write64(pa, v);
}

void pip_model_mem_clear(int h) {
  if (Model* m = get(h)) m->mem_clear();
}

int pip_model_mem_num_pages(int h) {
  Model* m = get(h);
  if (!m) return 0;
  slots()[h].pages = m->mem_pages();
  return (int)slots()[h].pages.size();
}

unsigned long long pip_model_mem_page(int h, int i) {
  if (!get(h) || i < 0 || (size_t)i >= slots()[h].pages.size()) return 0;
  return slots()[h].pages[i];
}

// ---- translation, faults, bus errors
void pip_model_map_page(int h, unsigned long long va, unsigned long long pa) {
  if (Model* m = get(h)) m->map_page(va, pa);
}

void pip_model_unmap_page(int h, unsigned long long va) {
  if (Model* m = get(h)) m->unmap_page(va);
}

void pip_model_set_page_fault(int h, unsigned long long va, int load, int store) {
  if (Model* m = get(h))
    m->set_page_fault(va, (pip_model::Fault)load, (pip_model::Fault)store);
}

void pip_model_clear_page_faults(int h) {
  if (Model* m = get(h)) m->clear_page_faults();
}

void pip_model_add_bus_error(int h, unsigned long long lo, unsigned long long hi, int resp) {
  if (Model* m = get(h)) m->add_bus_error(lo, hi, (pip_model::Resp)resp);
}

void pip_model_clear_bus_errors(int h) {
  if (Model* m = get(h)) m->clear_bus_errors();
}

// ---- execution
unsigned long long pip_model_execute(int h, unsigned int insn, unsigned long long pc,
                                     unsigned long long opa, unsigned long long opb,
                                     int vtype, unsigned long long vl,
                                     unsigned long long vstart, int frm, int vxrm, int priv,
                                     int commit) {
  Model* m = get(h);
  if (!m) return PROBE;
  pip_model::Insn in;
  in.bits = insn;
  in.pc = pc;
  in.opa = opa;
  in.opb = opb;
  in.snap = snapshot(vtype, vl, vstart, frm, vxrm, priv);
  const Result& r = m->execute(in, commit != 0);
  if (!commit) {
    slots()[h].probe = &r;
    return PROBE;
  }
  return r.seq;
}

unsigned long long pip_model_num_executed(int h) {
  Model* m = get(h);
  return m ? m->num_executed() : 0;
}

void pip_model_release_before(int h, unsigned long long seq) {
  if (Model* m = get(h)) m->release_before(seq);
}

int pip_model_has_result(int h, unsigned long long seq) { return res(h, seq) != nullptr; }

// Result fields: see the field numbers in pip_model_dpi_pkg.sv.
unsigned long long pip_model_res(int h, unsigned long long seq, int field) {
  const Result* r = res(h, seq);
  if (!r) return 0;
  switch (field) {
    case 0: return r->trap;
    case 1: return r->partial;
    case 2: return r->cause;
    case 3: return r->tval;
    case 4: return r->elem;
    case 5: return r->vl_trimmed;
    case 6: return r->new_vl;
    case 7: return r->fflags;
    case 8: return r->vxsat;
    case 9: return r->xres_valid;
    case 10: return r->xres;
    case 11: return r->bus_error;
    case 12: return r->bus_error_write;
    case 13: return r->bus_error_resp;
    case 14: return r->bus_error_addr;
    case 15: return r->writes.size();
    case 16: return r->st_elem_pa.size();
    case 17: return r->st_elem_bytes;
    default: return 0;
  }
}

// Store seq: physical address of byte 0 of its i-th active body element (element order).
unsigned long long pip_model_res_store_elem(int h, unsigned long long seq, int i) {
  const Result* r = res(h, seq);
  if (!r || i < 0 || (size_t)i >= r->st_elem_pa.size()) return ~0ull;
  return r->st_elem_pa[i];
}

int pip_model_res_write_reg(int h, unsigned long long seq, int i) {
  const Result* r = res(h, seq);
  if (!r || i < 0 || (size_t)i >= r->writes.size()) return -1;
  return (int)r->writes[i].reg;
}

int pip_model_res_write_eg(int h, unsigned long long seq, int i) {
  const Result* r = res(h, seq);
  if (!r || i < 0 || (size_t)i >= r->writes.size()) return -1;
  return (int)r->writes[i].eg;
}

unsigned long long pip_model_res_write_lane(int h, unsigned long long seq, int i, int lane) {
  const Result* r = res(h, seq);
  if (!r || i < 0 || (size_t)i >= r->writes.size() || lane < 0 ||
      (size_t)lane >= r->writes[i].lanes.size())
    return 0;
  return r->writes[i].lanes[lane];
}

int pip_model_wrote(int h, unsigned long long seq, int reg, int eg) {
  if (seq == PROBE) {
    const Result* r = res(h, seq);
    if (!r) return 0;
    for (const auto& w : r->writes)
      if ((int)w.reg == reg && (int)w.eg == eg) return 1;
    return 0;
  }
  Model* m = get(h);
  return m && m->wrote(seq, reg, eg);
}

unsigned long long pip_model_expected(int h, unsigned long long seq, int reg, int eg,
                                      int lane) {
  Model* m = get(h);
  return m ? m->expected(seq, reg, eg, lane) : 0;
}

// ---- decode
int pip_model_decode(int h, unsigned int insn, int vtype, unsigned long long vl,
                     unsigned long long vstart, int frm) {
  Model* m = get(h);
  if (!m) return 0;
  slots()[h].dec = m->decode(insn, snapshot(vtype, vl, vstart, frm, 0, 3));
  return slots()[h].dec.legal;
}

// Decoded fields of the last pip_model_decode: see the field numbers in the SV package.
long long pip_model_dec(int h, int field) {
  if (!get(h)) return 0;
  const Decoded& d = slots()[h].dec;
  switch (field) {
    case 0: return d.legal;
    case 1: return d.unit;
    case 2: return d.op;
    case 3: return d.vm;
    case 4: return d.vd;
    case 5: return d.vs1;
    case 6: return d.vs2;
    case 7: return d.src1;
    case 8: return d.vs2_rd;
    case 9: return d.vd_rd;
    case 10: return d.vd_wr;
    case 11: return d.vd_mask;
    case 12: return d.vs1_mask;
    case 13: return d.vs2_mask;
    case 14: return d.v0_rd;
    case 15: return d.eew_vd;
    case 16: return d.eew_vs1;
    case 17: return d.eew_vs2;
    case 18: return d.emul_vd;
    case 19: return d.emul_vs1;
    case 20: return d.emul_vs2;
    case 21: return d.nonseq_vs1;
    case 22: return d.nonseq_vs2;
    case 23: return (long long)d.evl;
    case 24: return d.vxsat_wr;
    case 25: return d.fp;
    case 26: return d.xres;
    case 27: return d.mem_store;
    case 28: return d.mem_mop;
    case 29: return d.mem_umop;
    case 30: return d.mem_nf;
    case 31: return d.is_vector;
    case 32: return d.rvv_legal;
    case 33: return d.iclass;
    default: return 0;
  }
}

}  // extern "C"
