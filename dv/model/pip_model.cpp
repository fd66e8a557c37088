// pip_model.cpp: state, memory, history and the public API of the reference model.
#include <algorithm>
#include <cstring>
#include <stdexcept>

#include "pip_model_int.h"

namespace pip_model {

// ------------------------------------------------------------------------------------------
// Impl
// ------------------------------------------------------------------------------------------
Model::Impl::Impl(const Config& c) : cfg(c) {
  if (c.lanes == 0 || c.vlen < 64 * c.lanes || (c.vlen % (64 * c.lanes)) != 0 ||
      (c.vlen & (c.vlen - 1)) != 0)
    throw std::invalid_argument("pip_model: VLEN must be a power of 2 and a multiple of DLEN");
  if (c.axi_bytes == 0 || (c.axi_bytes & (c.axi_bytes - 1)) != 0)
    throw std::invalid_argument("pip_model: AXI data width must be a power of 2");
  vlenb = c.vlen / 8;
  dlenb = 8 * c.lanes;
  egs = c.vlen / (64 * c.lanes);
  reset();
}

void Model::Impl::reset() {
  vrf.assign(32 * (size_t)vlenb, 0);
  mem.clear();
  pmap.clear();
  faults.clear();
  buserr.clear();
  hist.clear();
  hist_base = 0;
  base_vrf = vrf;
}

uint8_t Model::Impl::rd8(uint64_t pa) const {
  auto it = mem.find(pa >> 12);
  if (it == mem.end()) return 0;
  return (*it->second)[pa & 0xfff];
}

void Model::Impl::wr8(uint64_t pa, uint8_t v) {
  auto& p = mem[pa >> 12];
  if (!p) {
    p.reset(new std::array<uint8_t, 4096>());
    p->fill(0);
  }
  (*p)[pa & 0xfff] = v;
}

uint64_t Model::Impl::translate(uint64_t va) const {
  auto it = pmap.find(va >> 12);
  if (it == pmap.end()) return va;
  return (it->second << 12) | (va & 0xfff);
}

int Model::Impl::bus_error_at(uint64_t pa, bool beat) const {
  uint64_t lo = pa, hi = pa;
  if (beat) {
    lo = pa & ~(uint64_t)(cfg.axi_bytes - 1);
    hi = lo + cfg.axi_bytes - 1;
  }
  for (const auto& e : buserr)
    if (lo <= e.hi && e.lo <= hi) return e.resp;
  return 0;
}

void Model::Impl::execute(const Insn& in, Result& r, bool commit) {
  const Decoded d = decode(in.bits, in.snap);
  if (!d.legal) {
    r.trap = true;
    r.cause = CAUSE_ILLEGAL_INSN;
    r.tval = in.bits;
    r.elem = in.snap.vstart;
    return;
  }
  Exec x(*this, in, d, r);
  x.run();
  r.writes = std::move(x.egw);
  if (!commit) return;
  for (const auto& w : r.writes) {
    const size_t off = (size_t)w.reg * vlenb + (size_t)w.eg * dlenb;
    for (unsigned l = 0; l < cfg.lanes; l++)
      for (unsigned b = 0; b < 8; b++) vrf[off + 8 * l + b] = (uint8_t)(w.lanes[l] >> (8 * b));
  }
  for (const auto& w : x.memw) wr8(w.first, w.second);
}

// ------------------------------------------------------------------------------------------
// Model
// ------------------------------------------------------------------------------------------
Model::Model(const Config& cfg) : p_(new Impl(cfg)) {}
Model::~Model() = default;

const Config& Model::config() const { return p_->cfg; }
void Model::set_built_classes(uint32_t mask) { p_->cfg.built_classes = mask; }
unsigned Model::dlen() const { return p_->dlenb * 8; }
unsigned Model::egs_per_reg() const { return p_->egs; }
void Model::reset() { p_->reset(); }

uint64_t Model::vreg_word(unsigned reg, unsigned eg, unsigned lane) const {
  if (reg >= 32 || eg >= p_->egs || lane >= p_->cfg.lanes) return 0;
  const size_t off = (size_t)reg * p_->vlenb + (size_t)eg * p_->dlenb + 8 * lane;
  uint64_t v = 0;
  for (unsigned b = 0; b < 8; b++) v |= (uint64_t)p_->vrf[off + b] << (8 * b);
  return v;
}

void Model::set_vreg_word(unsigned reg, unsigned eg, unsigned lane, uint64_t value) {
  if (reg >= 32 || eg >= p_->egs || lane >= p_->cfg.lanes) return;
  const size_t off = (size_t)reg * p_->vlenb + (size_t)eg * p_->dlenb + 8 * lane;
  for (unsigned b = 0; b < 8; b++) {
    p_->vrf[off + b] = (uint8_t)(value >> (8 * b));
    if (p_->hist.empty()) p_->base_vrf[off + b] = p_->vrf[off + b];
  }
}

uint8_t Model::vreg_byte(unsigned reg, unsigned byte) const {
  if (reg >= 32 || byte >= p_->vlenb) return 0;
  return p_->vrf[(size_t)reg * p_->vlenb + byte];
}

void Model::set_vreg_byte(unsigned reg, unsigned byte, uint8_t value) {
  if (reg >= 32 || byte >= p_->vlenb) return;
  p_->vrf[(size_t)reg * p_->vlenb + byte] = value;
  if (p_->hist.empty()) p_->base_vrf[(size_t)reg * p_->vlenb + byte] = value;
}

uint8_t Model::mem_read8(uint64_t pa) const { return p_->rd8(pa); }
void Model::mem_write8(uint64_t pa, uint8_t value) { p_->wr8(pa, value); }

uint64_t Model::mem_read64(uint64_t pa) const {
  uint64_t v = 0;
  for (unsigned b = 0; b < 8; b++) v |= (uint64_t)p_->rd8(pa + b) << (8 * b);
  return v;
}

void Model::mem_write64(uint64_t pa, uint64_t value) {
  for (unsigned b = 0; b < 8; b++) p_->wr8(pa + b, (uint8_t)(value >> (8 * b)));
}

void Model::mem_clear() { p_->mem.clear(); }

std::vector<uint64_t> Model::mem_pages() const {
  std::vector<uint64_t> v;
  v.reserve(p_->mem.size());
  for (const auto& e : p_->mem) v.push_back(e.first);
  std::sort(v.begin(), v.end());
  return v;
}

void Model::map_page(uint64_t va, uint64_t pa) { p_->pmap[va >> 12] = pa >> 12; }
void Model::unmap_page(uint64_t va) { p_->pmap.erase(va >> 12); }

void Model::set_page_fault(uint64_t va, Fault load, Fault store) {
  if (load == FAULT_NONE && store == FAULT_NONE) p_->faults.erase(va >> 12);
  else p_->faults[va >> 12] = std::make_pair((uint8_t)load, (uint8_t)store);
}

void Model::clear_page_faults() { p_->faults.clear(); }

void Model::add_bus_error(uint64_t lo, uint64_t hi, Resp resp) {
  p_->buserr.push_back(BusErrRange{lo, hi, (uint8_t)resp});
}

void Model::clear_bus_errors() { p_->buserr.clear(); }

Decoded Model::decode(uint32_t bits, const Snapshot& snap) const {
  return p_->decode(bits, snap);
}

const Result& Model::execute(const Insn& insn, bool commit) {
  Result r;
  r.seq = p_->hist_base + p_->hist.size();
  p_->execute(insn, r, commit);
  if (!commit) {
    p_->scratch = std::move(r);
    return p_->scratch;
  }
  p_->hist.push_back(std::move(r));
  return p_->hist.back();
}

uint64_t Model::num_executed() const { return p_->hist_base + p_->hist.size(); }

bool Model::has_result(uint64_t seq) const {
  return seq >= p_->hist_base && seq < p_->hist_base + p_->hist.size();
}

const Result& Model::result(uint64_t seq) const {
  if (!has_result(seq)) throw std::out_of_range("pip_model: result not held");
  return p_->hist[seq - p_->hist_base];
}

bool Model::wrote(uint64_t seq, unsigned reg, unsigned eg) const {
  if (!has_result(seq)) return false;
  for (const auto& w : p_->hist[seq - p_->hist_base].writes)
    if (w.reg == reg && w.eg == eg) return true;
  return false;
}

uint64_t Model::expected(uint64_t seq, unsigned reg, unsigned eg, unsigned lane) const {
  if (reg >= 32 || eg >= p_->egs || lane >= p_->cfg.lanes) return 0;
  if (seq >= p_->hist_base) {
    uint64_t n = std::min<uint64_t>(seq - p_->hist_base + 1, p_->hist.size());
    while (n-- > 0) {
      for (const auto& w : p_->hist[n].writes)
        if (w.reg == reg && w.eg == eg) return w.lanes[lane];
    }
  }
  const size_t off = (size_t)reg * p_->vlenb + (size_t)eg * p_->dlenb + 8 * lane;
  uint64_t v = 0;
  for (unsigned b = 0; b < 8; b++) v |= (uint64_t)p_->base_vrf[off + b] << (8 * b);
  return v;
}

void Model::release_before(uint64_t seq) {
  while (!p_->hist.empty() && p_->hist_base < seq) {
    for (const auto& w : p_->hist.front().writes) {
      const size_t off = (size_t)w.reg * p_->vlenb + (size_t)w.eg * p_->dlenb;
      for (unsigned l = 0; l < p_->cfg.lanes; l++)
        for (unsigned b = 0; b < 8; b++)
          p_->base_vrf[off + 8 * l + b] = (uint8_t)(w.lanes[l] >> (8 * b));
    }
    p_->hist.pop_front();
    p_->hist_base++;
  }
}

}  // namespace pip_model
