// model_vs_spike: replays a Spike trace (dv/spike/trace.py) through the C++ reference model
// and compares the model with Spike, instruction by instruction, and the final memory image.
//
// Per committed vector instruction: every element of the destination group that must be
// equal (prestart elements, active body elements, inactive body elements under mask
// undisturbed, tail elements under tail undisturbed; for mask destinations the tail is
// don't-care), the scalar result, the trimmed vl of fault-only-first loads, vxsat, fflags
// (the model's flags must be non-zero and within Spike's accrued value exactly when Spike
// reports a write of fflags), and the bytes of vector stores. After each instruction the
// model's register file and the stored bytes are set to Spike's values, so that agnostic
// elements (all ones in the model) never spread into later comparisons. At the end every
// word of Spike's final memory image and of the model's written pages must agree.
// Waived check (listed in the summary): the result element and the fflags of the unordered FP
// reductions vfredusum, vfwredusum, vfredmin and vfredmax with an active element, which the
// model computes in the permute unit's tree order and Spike in its own order; their tail is
// still compared. Without an active element their result and flags are compared (vs1[0] for
// min and max, the same for the sums but a NaN, canonicalized with NV for a signalling one).
// The trace format is specified in doc/units/programs.rst.
//
// Use: standalone (built with -DPIP_MODEL_VS_SPIKE_MAIN) as
//   model_vs_spike <trace base> <vlen> <lanes> <axi bytes>
// or over DPI-C as pip_model_vs_spike(base, vlen, lanes, axi_bytes) from a testbench.
// Both return the number of mismatches (-1 if the trace cannot be read).
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <map>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "dv/model/pip_model.h"

namespace {

using pip_model::Decoded;
using pip_model::Model;

constexpr unsigned kMaxReports = 20;
constexpr uint64_t kPage = 4096;

struct MemWrite {
  uint64_t addr = 0;
  unsigned size = 0;
  uint64_t data = 0;
};

struct TraceInsn {
  bool valid = false;
  uint64_t num = 0;
  pip_model::Insn insn;
  uint64_t vtype_csr = 0;
  std::vector<std::pair<unsigned, std::vector<uint8_t>>> vwrites;
  bool has_x = false, has_f = false;
  uint64_t xval = 0;
  bool has_vl = false, has_vxsat = false, has_fflags = false;
  uint64_t vl_val = 0, fflags_val = 0;
  std::vector<MemWrite> mwrites;
};

class Checker {
 public:
  Checker(const std::string& base, unsigned vlen, unsigned lanes, unsigned axi_bytes)
      : base_(base), vlenb_(vlen / 8), spike_vrf_(32, std::vector<uint8_t>(vlen / 8, 0)) {
    pip_model::Config cfg;
    cfg.vlen = vlen;
    cfg.lanes = lanes;
    cfg.axi_bytes = axi_bytes;
    model_ = std::make_unique<Model>(cfg);
  }

  int run();

 private:
  void report(const TraceInsn& t, const std::string& what);
  void process(TraceInsn& t);
  void compare_vd(const TraceInsn& t, const Decoded& d, const std::vector<uint8_t>& v0_old,
                  const std::vector<uint8_t>& vs1_old, const pip_model::Result& r);
  void compare_group(const TraceInsn& t, unsigned vd, unsigned nregs, unsigned eew_bytes,
                     bool mask_dest, bool all_active, bool tail_cares, uint64_t vl,
                     uint64_t body_end, uint64_t spurious_end,
                     const std::vector<uint8_t>& v0_old);
  bool load_image(const std::string& path, std::map<uint64_t, uint64_t>* image);
  std::vector<uint8_t> parse_vreg(const std::string& hex) const;

  std::string base_;
  unsigned vlenb_;
  std::unique_ptr<Model> model_;
  std::vector<std::vector<uint8_t>> spike_vrf_;
  uint64_t mem_base_ = 0, mem_size_ = 0;
  unsigned mismatches_ = 0, reported_ = 0, insns_ = 0, bad_insns_ = 0;
  uint64_t compared_ = 0;  // elements, mask bits and stored bytes compared
  bool waive_ = false;     // this instruction is an unordered FP reduction
  unsigned waived_ = 0;    // unordered FP reduction results not compared
  bool insn_bad_ = false;
  std::map<std::string, unsigned> by_class_;
};

std::string hex(uint64_t v) {
  char buf[24];
  std::snprintf(buf, sizeof buf, "%llx", static_cast<unsigned long long>(v));
  return buf;
}

// Operation class of an instruction for the summary: unit and operation code of the model.
std::string insn_class(const Decoded& d) {
  static const char* const kUnits[] = {"arith0", "arith1", "arith2", "perm", "lsu"};
  std::string s = d.unit <= 4 ? kUnits[d.unit] : "unit?";
  if (!d.legal) return "illegal-in-model";
  return s + "/op" + std::to_string(d.op) + (d.fp ? "/fp" : "");
}

void Checker::report(const TraceInsn& t, const std::string& what) {
  ++mismatches_;
  insn_bad_ = true;
  if (reported_ < kMaxReports) {
    ++reported_;
    std::printf("MISMATCH #%llx pc %s insn %08x vtype %s vl %llu vstart %llu: %s\n",
                static_cast<unsigned long long>(t.num), hex(t.insn.pc).c_str(), t.insn.bits,
                hex(t.vtype_csr).c_str(), static_cast<unsigned long long>(t.insn.snap.vl),
                static_cast<unsigned long long>(t.insn.snap.vstart), what.c_str());
  }
}

std::vector<uint8_t> Checker::parse_vreg(const std::string& h) const {
  // Most significant byte first, as Spike prints it
  std::vector<uint8_t> v(vlenb_, 0);
  for (unsigned b = 0; b < vlenb_ && 2 * (b + 1) <= h.size(); ++b) {
    v[b] = static_cast<uint8_t>(std::stoul(h.substr(h.size() - 2 * (b + 1), 2), nullptr, 16));
  }
  return v;
}

bool Checker::load_image(const std::string& path, std::map<uint64_t, uint64_t>* image) {
  std::ifstream in(path);
  if (!in) return false;
  std::string a, d;
  while (in >> a >> d) (*image)[std::stoull(a, nullptr, 16)] = std::stoull(d, nullptr, 16);
  return true;
}

bool bit(const std::vector<uint8_t>& r, uint64_t i) { return (r[i / 8] >> (i % 8)) & 1; }

// Some body element [vstart, vl) is active (v0 as before the instruction)
bool any_active(const TraceInsn& t, const std::vector<uint8_t>& v0) {
  const bool vm = (t.insn.bits >> 25) & 1;
  for (uint64_t i = t.insn.snap.vstart; i < t.insn.snap.vl; ++i) {
    if (vm || bit(v0, i)) return true;
  }
  return false;
}

// vfredusum, vfwredusum, vfredmin, vfredmax (OPFVV funct6 0x01, 0x31, 0x05, 0x07)
bool unordered_fred(uint32_t bits) {
  const unsigned funct6 = bits >> 26;
  return (bits & 0x7f) == 0x57 && ((bits >> 12) & 7) == 1 &&
         (funct6 == 0x01 || funct6 == 0x31 || funct6 == 0x05 || funct6 == 0x07);
}

void Checker::compare_vd(const TraceInsn& t, const Decoded& d,
                         const std::vector<uint8_t>& v0_old,
                         const std::vector<uint8_t>& vs1_old, const pip_model::Result& r) {
  const uint32_t bits = t.insn.bits;
  const unsigned opcode = bits & 0x7f;
  const unsigned funct3 = (bits >> 12) & 7;
  const unsigned funct6 = bits >> 26;
  const bool vm = (bits >> 25) & 1;
  const auto& snap = t.insn.snap;
  const unsigned vd = (bits >> 7) & 31;
  uint64_t vl = snap.vl;
  uint64_t spurious_end = 0;  // fault-only-first: [new vl, old vl) is don't-care
  if (t.has_vl) {
    spurious_end = vl;
    vl = t.vl_val;
  }
  bool all_active = vm;
  bool tail_cares = !snap.vtype.vta;
  bool mask_dest = d.vd_mask;
  unsigned eew_bytes = 1u << d.eew_vd;
  int emul = d.emul_vd;
  uint64_t body_end = vl;
  unsigned nfields = 1;  // segment loads: NF groups of EMUL registers from vd on

  if (opcode == 0x07) {
    const unsigned mop = (bits >> 26) & 3;
    const unsigned lumop = (bits >> 20) & 31;
    if (!(mop == 0 && lumop == 8)) nfields = ((bits >> 29) & 7) + 1;
    if (mop == 0 && lumop == 8) {  // whole-register load: every byte is body
      const unsigned nreg = ((bits >> 29) & 7) + 1;
      eew_bytes = 1u << d.eew_vd;
      emul = nreg == 1 ? 0 : nreg == 2 ? 1 : nreg == 4 ? 2 : 3;
      body_end = nreg * vlenb_ / eew_bytes;
      all_active = true;
      tail_cares = false;
    } else if (mop == 0 && lumop == 11) {  // vlm.v: bytes, evl = ceil(vl / 8), mask tail
      eew_bytes = 1;
      emul = 0;
      body_end = (snap.vl + 7) / 8;
      all_active = true;
      tail_cares = false;
      mask_dest = false;
    }
  } else if (opcode == 0x57) {
    const bool opiv = funct3 == 0 || funct3 == 3 || funct3 == 4;
    if (opiv && ((funct6 >= 0x10 && funct6 <= 0x13) || funct6 == 0x17)) all_active = true;
    if (funct3 == 5 && funct6 == 0x17) all_active = true;  // vfmerge, vfmv.v.f
    const bool red_int = funct3 == 2 && funct6 <= 0x07;
    const bool red_wint = funct3 == 0 && (funct6 == 0x30 || funct6 == 0x31);
    const bool red_fp = funct3 == 1 && (funct6 == 0x01 || funct6 == 0x03 || funct6 == 0x05 ||
                                        funct6 == 0x07 || funct6 == 0x31 || funct6 == 0x33);
    const bool mv_s = (funct3 == 6 || funct3 == 5) && funct6 == 0x10;  // vmv.s.x, vfmv.s.f
    if (red_int || red_wint || red_fp) {
      emul = 0;
      body_end = vl > 0 ? 1 : 0;
      all_active = true;
    } else if (mv_s) {
      emul = 0;
      body_end = (vl > 0 && snap.vstart < vl) ? 1 : 0;
      all_active = true;
    } else if (funct3 == 3 && funct6 == 0x27) {  // vmv<nr>r.v
      const unsigned nreg = ((bits >> 15) & 7) + 1;
      emul = nreg == 1 ? 0 : nreg == 2 ? 1 : nreg == 4 ? 2 : 3;
      body_end = nreg * vlenb_ / eew_bytes;
      all_active = true;
      tail_cares = false;
    } else if (funct3 == 2 && funct6 == 0x17) {  // vcompress.vm: body = packed elements
      uint64_t n = 0;
      for (uint64_t i = 0; i < vl; ++i) n += bit(vs1_old, i);
      body_end = n;
      all_active = true;
    }
  }
  const unsigned nregs = emul > 0 ? 1u << emul : 1;
  if (vd + nfields * nregs > 32) {
    report(t, "destination group past v31 in the model's decode");
    return;
  }
  // Registers the model wrote outside the destination groups
  for (const auto& w : r.writes) {
    if (w.reg < vd || w.reg >= vd + nfields * nregs) {
      report(t, "model wrote v" + std::to_string(w.reg) + " outside the destination group");
    }
  }
  for (unsigned f = 0; f < nfields; ++f) {
    compare_group(t, vd + f * nregs, nregs, eew_bytes, mask_dest, all_active, tail_cares, vl,
                  body_end, spurious_end, v0_old);
  }
}

// Compares one destination group (vd, nregs registers) of the model with Spike's.
void Checker::compare_group(const TraceInsn& t, unsigned vd, unsigned nregs, unsigned eew_bytes,
                            bool mask_dest, bool all_active, bool tail_cares, uint64_t vl,
                            uint64_t body_end, uint64_t spurious_end,
                            const std::vector<uint8_t>& v0_old) {
  const auto& snap = t.insn.snap;
  auto spike_byte = [&](unsigned byte) {
    return spike_vrf_[vd + byte / vlenb_][byte % vlenb_];
  };
  auto model_byte = [&](unsigned byte) {
    return model_->vreg_byte(vd + byte / vlenb_, byte % vlenb_);
  };
  unsigned bad = 0;
  std::string first;
  if (mask_dest) {
    for (uint64_t i = 0; i < uint64_t(vlenb_) * 8; ++i) {
      bool cares;
      if (i < snap.vstart) {
        cares = true;
      } else if (i < vl) {
        cares = all_active || bit(v0_old, i) || !snap.vtype.vma;
      } else {
        cares = false;
      }
      if (!cares) continue;
      ++compared_;
      const bool s = (spike_byte(i / 8) >> (i % 8)) & 1;
      const bool m = (model_byte(i / 8) >> (i % 8)) & 1;
      if (s != m && bad++ == 0) {
        first = "mask bit " + std::to_string(i) + ": model " + std::to_string(m) + ", Spike " +
                std::to_string(s);
      }
    }
  } else {
    const uint64_t nelem = uint64_t(nregs) * vlenb_ / eew_bytes;
    for (uint64_t i = 0; i < nelem; ++i) {
      bool cares;
      if (waive_ && i == 0) {
        cares = false;  // waived: tree order against Spike's order
      } else if (i < snap.vstart) {
        cares = true;
      } else if (i < body_end) {
        cares = all_active || bit(v0_old, i) || !snap.vtype.vma;
      } else if (i < spurious_end) {
        // Past the trimmed vl: tail, and active elements may hold spurious loads
        cares = tail_cares && !(all_active || bit(v0_old, i));
      } else {
        cares = tail_cares;
      }
      if (!cares) continue;
      ++compared_;
      uint64_t s = 0, m = 0;
      for (unsigned b = 0; b < eew_bytes; ++b) {
        s |= uint64_t(spike_byte(i * eew_bytes + b)) << (8 * b);
        m |= uint64_t(model_byte(i * eew_bytes + b)) << (8 * b);
      }
      if (s != m && bad++ == 0) {
        first = "v" + std::to_string(vd) + " element " + std::to_string(i) + ": model " +
                hex(m) + ", Spike " + hex(s);
      }
    }
  }
  if (bad > 0) report(t, std::to_string(bad) + " element(s) differ, first " + first);
}

void Checker::process(TraceInsn& t) {
  if (!t.valid) return;
  t.valid = false;
  ++insns_;
  insn_bad_ = false;
  const std::vector<uint8_t> v0_old = spike_vrf_[0];
  const std::vector<uint8_t> vs1_old = spike_vrf_[(t.insn.bits >> 15) & 31];
  for (const auto& w : t.vwrites) spike_vrf_[w.first] = w.second;

  const Decoded d = model_->decode(t.insn.bits, t.insn.snap);
  const pip_model::Result& r = model_->execute(t.insn);
  waive_ = unordered_fred(t.insn.bits) && any_active(t, v0_old);
  if (waive_) ++waived_;
  if (r.trap) {
    report(t, "model traps (cause " + std::to_string(r.cause) + ", element " +
                  std::to_string(r.elem) + "); Spike completed it");
  } else {
    if (d.vd_wr) compare_vd(t, d, v0_old, vs1_old, r);
    if (t.has_vl != r.vl_trimmed || (t.has_vl && r.new_vl != t.vl_val)) {
      report(t, "fault-only-first vl: model " +
                    (r.vl_trimmed ? std::to_string(r.new_vl) : std::string("not trimmed")) +
                    ", Spike " +
                    (t.has_vl ? std::to_string(t.vl_val) : std::string("not trimmed")));
    }
    if (t.has_vxsat != r.vxsat) {
      report(t, std::string("vxsat: model ") + (r.vxsat ? "set" : "clear") + ", Spike " +
                    (t.has_vxsat ? "set" : "clear"));
    }
    const bool flags_ok = waive_ ||
                          (t.has_fflags ? (r.fflags != 0 && (r.fflags & ~t.fflags_val) == 0)
                                        : r.fflags == 0);
    if (!flags_ok) {
      report(t, "fflags: model " + hex(r.fflags) + ", Spike " +
                    (t.has_fflags ? "accrued " + hex(t.fflags_val) : std::string("none")));
    }
    if (t.has_x || t.has_f) {
      uint64_t mask = ~0ull;
      const unsigned sew_bits = 8u << t.insn.snap.vtype.vsew;
      if (t.has_f && sew_bits < 64) mask = (1ull << sew_bits) - 1;
      if (!r.xres_valid || ((r.xres ^ t.xval) & mask) != 0) {
        report(t, "scalar result: model " + (r.xres_valid ? hex(r.xres) : std::string("none")) +
                      ", Spike " + hex(t.xval));
      }
    }
  }
  // Stored bytes (the last write of each byte, in Spike's element order), then resynchronise
  std::map<uint64_t, uint8_t> stored;
  for (const auto& m : t.mwrites) {
    for (unsigned b = 0; b < m.size; ++b) stored[m.addr + b] = (m.data >> (8 * b)) & 0xff;
  }
  unsigned bad_bytes = 0;
  std::string first;
  for (const auto& sb : stored) {
    const uint8_t mv = model_->mem_read8(sb.first);
    ++compared_;
    if (mv != sb.second && bad_bytes++ == 0) {
      first = hex(sb.first) + ": model " + hex(mv) + ", Spike " + hex(sb.second);
    }
    model_->mem_write8(sb.first, sb.second);
  }
  if (bad_bytes > 0) {
    report(t, std::to_string(bad_bytes) + " stored byte(s) differ, first " + first);
  }
  // Resynchronise the register file with Spike
  for (unsigned reg = 0; reg < 32; ++reg) {
    for (unsigned b = 0; b < vlenb_; ++b) model_->set_vreg_byte(reg, b, spike_vrf_[reg][b]);
  }
  if (insn_bad_) {
    ++bad_insns_;
    ++by_class_[insn_class(d)];
  }
}

int Checker::run() {
  const std::string name = base_.substr(base_.find_last_of('/') + 1);
  std::map<uint64_t, uint64_t> initial, final_image;
  std::ifstream in(base_ + ".trace");
  if (!in || !load_image(base_ + ".mem", &initial) ||
      !load_image(base_ + ".final.mem", &final_image)) {
    std::printf("%s: cannot read %s.{trace,mem,final.mem}\n", name.c_str(), base_.c_str());
    return -1;
  }
  for (const auto& w : initial) model_->mem_write64(w.first, w.second);

  TraceInsn cur;
  std::string line;
  bool ended = false;
  uint64_t exit_code = 0;
  while (std::getline(in, line)) {
    std::istringstream ls(line);
    char tag = 0;
    ls >> tag;
    std::string f1, f2, f3;
    if (tag == 'H') {
      std::string vlen, elen, base, size;
      ls >> vlen >> elen >> base >> size;
      if (std::stoul(vlen, nullptr, 16) != vlenb_ * 8) {
        std::printf("%s: trace VLEN %lu differs from the model's %u\n", name.c_str(),
                    std::stoul(vlen, nullptr, 16), vlenb_ * 8);
        return -1;
      }
      mem_base_ = std::stoull(base, nullptr, 16);
      mem_size_ = std::stoull(size, nullptr, 16);
      // Memory outside [base, base + size) raises access faults, as in Spike
      for (uint64_t p = 1; p <= 16; ++p) {
        model_->set_page_fault(mem_base_ + mem_size_ + (p - 1) * kPage, pip_model::FAULT_ACCESS,
                               pip_model::FAULT_ACCESS);
        model_->set_page_fault(mem_base_ - p * kPage, pip_model::FAULT_ACCESS,
                               pip_model::FAULT_ACCESS);
      }
    } else if (tag == 'I') {
      process(cur);
      std::string f[10];
      for (auto& x : f) ls >> x;
      cur = TraceInsn();
      cur.valid = true;
      cur.num = std::stoull(f[0], nullptr, 16);
      cur.insn.pc = std::stoull(f[1], nullptr, 16);
      cur.insn.bits = static_cast<uint32_t>(std::stoul(f[2], nullptr, 16));
      cur.insn.opa = std::stoull(f[3], nullptr, 16);
      cur.insn.opb = std::stoull(f[4], nullptr, 16);
      cur.vtype_csr = std::stoull(f[5], nullptr, 16);
      cur.insn.snap.vtype = pip_model::vtype_from_csr(cur.vtype_csr);
      cur.insn.snap.vl = std::stoull(f[6], nullptr, 16);
      cur.insn.snap.vstart = std::stoull(f[7], nullptr, 16);
      cur.insn.snap.frm = static_cast<uint8_t>(std::stoul(f[8], nullptr, 16));
      cur.insn.snap.vxrm = static_cast<uint8_t>(std::stoul(f[9], nullptr, 16));
    } else if (tag == 'W') {
      ls >> f1 >> f2;
      cur.vwrites.emplace_back(std::stoul(f1, nullptr, 16), parse_vreg(f2));
    } else if (tag == 'X' || tag == 'F') {
      ls >> f1 >> f2;
      (tag == 'X' ? cur.has_x : cur.has_f) = true;
      cur.xval = std::stoull(f2, nullptr, 16);
    } else if (tag == 'C') {
      ls >> f1 >> f2;
      const unsigned csr = std::stoul(f1, nullptr, 16);
      const uint64_t v = std::stoull(f2, nullptr, 16);
      if (csr == 0xc20) {
        cur.has_vl = true;
        cur.vl_val = v;
      } else if (csr == 0x009) {
        cur.has_vxsat = v != 0;
      } else if (csr == 0x001) {
        cur.has_fflags = true;
        cur.fflags_val = v;
      }
    } else if (tag == 'M' || tag == 'S') {
      ls >> f1 >> f2 >> f3;
      MemWrite m;
      m.addr = std::stoull(f1, nullptr, 16);
      m.size = static_cast<unsigned>(std::stoul(f2, nullptr, 16));
      m.data = std::stoull(f3, nullptr, 16);
      if (tag == 'M') {
        cur.mwrites.push_back(m);
      } else {
        process(cur);
        for (unsigned b = 0; b < m.size; ++b) {
          model_->mem_write8(m.addr + b, (m.data >> (8 * b)) & 0xff);
        }
      }
    } else if (tag == 'E') {
      process(cur);
      ls >> f1;
      exit_code = std::stoull(f1, nullptr, 16);
      ended = true;
    }
  }
  if (!ended) {
    std::printf("%s: trace has no end record\n", name.c_str());
    return -1;
  }
  // Final memory image: Spike's words and every word of the pages the model wrote
  unsigned mem_bad = 0;
  auto check_word = [&](uint64_t addr) {
    const auto it = final_image.find(addr);
    const uint64_t s = it == final_image.end() ? 0 : it->second;
    const uint64_t m = model_->mem_read64(addr);
    if (s != m && mem_bad++ < 5) {
      std::printf("MISMATCH final memory at %s: model %016llx, Spike %016llx\n",
                  hex(addr).c_str(), static_cast<unsigned long long>(m),
                  static_cast<unsigned long long>(s));
    }
  };
  for (const auto& w : final_image) check_word(w.first);
  for (uint64_t page : model_->mem_pages()) {
    for (uint64_t a = page * kPage; a < (page + 1) * kPage; a += 8) {
      if (final_image.find(a) == final_image.end()) check_word(a);
    }
  }
  mismatches_ += mem_bad;
  std::printf("%s: %u vector instructions, %u mismatching, %llu elements and bytes compared, "
              "%u memory words differ, program exit code %llu\n",
              name.c_str(), insns_, bad_insns_, static_cast<unsigned long long>(compared_),
              mem_bad, static_cast<unsigned long long>(exit_code));
  if (waived_ > 0) {
    std::printf("%s: waived: result and fflags of %u unordered FP reductions (vfredusum, "
                "vfwredusum, vfredmin, vfredmax): the model follows the permute unit's tree "
                "order, Spike its own\n",
                name.c_str(), waived_);
  }
  if (insns_ == 0 || compared_ == 0 || exit_code != 0) {
    std::printf("%s: nothing compared or the program failed its self-check\n", name.c_str());
    ++mismatches_;
  }
  for (const auto& c : by_class_) {
    std::printf("%s:   %u mismatching instructions of class %s\n", name.c_str(), c.second,
                c.first.c_str());
  }
  return static_cast<int>(mismatches_);
}

}  // namespace

extern "C" int pip_model_vs_spike(const char* base, int vlen, int lanes, int axi_bytes) {
  Checker c(base, static_cast<unsigned>(vlen), static_cast<unsigned>(lanes),
            static_cast<unsigned>(axi_bytes));
  return c.run();
}

#ifdef PIP_MODEL_VS_SPIKE_MAIN
int main(int argc, char** argv) {
  if (argc != 5) {
    std::fprintf(stderr, "usage: %s <trace base> <vlen> <lanes> <axi bytes>\n", argv[0]);
    return 2;
  }
  const int n = pip_model_vs_spike(argv[1], std::atoi(argv[2]), std::atoi(argv[3]),
                                   std::atoi(argv[4]));
  return n == 0 ? 0 : 1;
}
#endif
