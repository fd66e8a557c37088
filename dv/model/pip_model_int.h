// pip_model_int.h: internal definitions of the Pipit-VPU reference model.
//
// Shared by the model's source files only; users include pip_model.h.
#ifndef PIP_MODEL_INT_H
#define PIP_MODEL_INT_H

#include <array>
#include <deque>
#include <map>
#include <memory>
#include <unordered_map>
#include <vector>

#include "pip_model.h"

namespace pip_model {

// Internal operation codes (Decoded::iop).
enum Iop : uint16_t {
  I_NONE,
  // integer element-wise
  I_ADD, I_SUB, I_RSUB, I_MINU, I_MIN, I_MAXU, I_MAX, I_AND, I_OR, I_XOR, I_ADC, I_SBC,
  I_MERGE, I_MVV, I_SADDU, I_SADD, I_SSUBU, I_SSUB, I_SLL, I_SMUL, I_SRL, I_SRA, I_SSRL,
  I_SSRA, I_NSRL, I_NSRA, I_NCLIPU, I_NCLIP, I_AADDU, I_AADD, I_ASUBU, I_ASUB, I_DIVU, I_DIV,
  I_REMU, I_REM, I_MULHU, I_MUL, I_MULHSU, I_MULH, I_MADD, I_NMSUB, I_MACC, I_NMSAC, I_WADDU,
  I_WADD, I_WSUBU, I_WSUB, I_WADDU_W, I_WADD_W, I_WSUBU_W, I_WSUB_W, I_WMULU, I_WMULSU,
  I_WMUL, I_WMACCU, I_WMACC, I_WMACCUS, I_WMACCSU, I_ZEXT, I_SEXT,
  // integer to mask
  I_MADC, I_MSBC, I_MSEQ, I_MSNE, I_MSLTU, I_MSLT, I_MSLEU, I_MSLE, I_MSGTU, I_MSGT,
  // mask
  I_MANDN, I_MAND, I_MOR, I_MXOR, I_MORN, I_MNAND, I_MNOR, I_MXNOR, I_MSBF, I_MSOF, I_MSIF,
  I_IOTA, I_ID, I_CPOP, I_FIRST,
  // permutes and moves
  I_MV_XS, I_MV_SX, I_SLIDEUP, I_SLIDEDOWN, I_SLIDE1UP, I_SLIDE1DOWN, I_RGATHER,
  I_RGATHEREI16, I_COMPRESS, I_MVNR,
  // integer reductions
  I_REDSUM, I_REDAND, I_REDOR, I_REDXOR, I_REDMINU, I_REDMIN, I_REDMAXU, I_REDMAX,
  I_WREDSUMU, I_WREDSUM,
  // floating point element-wise
  I_FADD, I_FSUB, I_FRSUB, I_FMUL, I_FDIV, I_FRDIV, I_FMIN, I_FMAX, I_FSGNJ, I_FSGNJN,
  I_FSGNJX, I_FMADD, I_FNMADD, I_FMSUB, I_FNMSUB, I_FMACC, I_FNMACC, I_FMSAC, I_FNMSAC,
  I_FWADD, I_FWSUB, I_FWADD_W, I_FWSUB_W, I_FWMUL, I_FWMACC, I_FWNMACC, I_FWMSAC, I_FWNMSAC,
  I_FMERGE, I_FMV_VF, I_FSQRT, I_FRSQRT7, I_FREC7, I_FCLASS,
  I_FCVT_XU_F, I_FCVT_X_F, I_FCVT_F_XU, I_FCVT_F_X, I_FCVT_RTZ_XU_F, I_FCVT_RTZ_X_F,
  I_FWCVT_XU_F, I_FWCVT_X_F, I_FWCVT_F_XU, I_FWCVT_F_X, I_FWCVT_F_F, I_FWCVT_RTZ_XU_F,
  I_FWCVT_RTZ_X_F, I_FNCVT_XU_F, I_FNCVT_X_F, I_FNCVT_F_XU, I_FNCVT_F_X, I_FNCVT_F_F,
  I_FNCVT_ROD_F_F, I_FNCVT_RTZ_XU_F, I_FNCVT_RTZ_X_F,
  // floating point to mask
  I_MFEQ, I_MFLE, I_MFLT, I_MFNE, I_MFGT, I_MFGE,
  // floating point moves and permutes
  I_FMV_FS, I_FMV_SF, I_FSLIDE1UP, I_FSLIDE1DOWN,
  // floating point reductions
  I_FREDUSUM, I_FREDOSUM, I_FREDMIN, I_FREDMAX, I_FWREDUSUM, I_FWREDOSUM,
  // memory
  I_LOAD, I_STORE,
  I_COUNT
};

// Execution classes (Decoded::cls).
enum Cls : uint8_t {
  CLS_NONE,
  CLS_ELEM,       // element-wise, vector destination
  CLS_CMP,        // element-wise, mask destination
  CLS_MASKLOGIC,  // mask-register logical
  CLS_RED,        // reduction to element 0
  CLS_SPECIAL,    // handled by its own routine (permutes, mask unary, moves)
  CLS_MEM
};

// Element state inside a destination while an instruction is computed.
enum ElemState : uint8_t { ES_OLD, ES_RES, ES_INACT, ES_TAIL };

// A destination register group being built.
struct Dest {
  unsigned reg = 0;
  unsigned eewb = 0;  // element bytes; 0: mask layout (one bit per element)
  unsigned nregs = 1;
  uint64_t nel = 0;
  std::vector<uint64_t> val;
  std::vector<uint8_t> st;
  uint64_t lo = 0, hi = 0;  // body range: EGs holding an element in [lo, hi) are written
  bool mask_tail_ones = false;  // tail always agnostic (mask destinations, vlm.v)
};

struct BusErrRange {
  uint64_t lo, hi;
  uint8_t resp;
};

static inline uint64_t mask_bits(unsigned bits) {
  return bits >= 64 ? ~0ULL : ((1ULL << bits) - 1);
}
static inline int64_t sext(uint64_t v, unsigned bits) {
  if (bits >= 64) return (int64_t)v;
  uint64_t m = 1ULL << (bits - 1);
  v &= mask_bits(bits);
  return (int64_t)((v ^ m) - m);
}

// FP helpers (pip_model_fp.cpp). Values are raw bit patterns; flags are ORed into *fl.
namespace fp {
enum Fl : uint8_t { NX = 1, UF = 2, OF = 4, DZ = 8, NV = 16 };
uint64_t add(uint64_t a, uint64_t b, unsigned w, unsigned rm, uint8_t* fl);
uint64_t sub(uint64_t a, uint64_t b, unsigned w, unsigned rm, uint8_t* fl);
uint64_t mul(uint64_t a, uint64_t b, unsigned w, unsigned rm, uint8_t* fl);
uint64_t fma(uint64_t a, uint64_t b, uint64_t c, unsigned w, unsigned rm, uint8_t* fl);
uint64_t div(uint64_t a, uint64_t b, unsigned w, unsigned rm, uint8_t* fl);
uint64_t sqrt(uint64_t a, unsigned w, unsigned rm, uint8_t* fl);
uint64_t min(uint64_t a, uint64_t b, unsigned w, uint8_t* fl);
uint64_t max(uint64_t a, uint64_t b, unsigned w, uint8_t* fl);
bool eq(uint64_t a, uint64_t b, unsigned w, uint8_t* fl);
bool lt(uint64_t a, uint64_t b, unsigned w, uint8_t* fl);
bool le(uint64_t a, uint64_t b, unsigned w, uint8_t* fl);
uint64_t classify(uint64_t a, unsigned w);
uint64_t cvt_f2f(uint64_t a, unsigned wfrom, unsigned wto, unsigned rm, uint8_t* fl);
uint64_t cvt_f2i(uint64_t a, unsigned wf, unsigned wi, bool sgn, unsigned rm, uint8_t* fl);
uint64_t cvt_i2f(uint64_t a, unsigned wi, bool sgn, unsigned wf, unsigned rm, uint8_t* fl);
uint64_t rec7(uint64_t a, unsigned w, unsigned rm, uint8_t* fl);
uint64_t rsqrt7(uint64_t a, unsigned w, uint8_t* fl);
uint64_t neg(uint64_t a, unsigned w);
bool is_nan(uint64_t a, unsigned w);
uint64_t canonical_nan(unsigned w);
}  // namespace fp

struct Model::Impl {
  Config cfg;
  unsigned vlenb = 0;   // bytes per register
  unsigned dlenb = 0;   // bytes per EG
  unsigned egs = 0;     // EGs per register

  std::vector<uint8_t> vrf;
  std::unordered_map<uint64_t, std::unique_ptr<std::array<uint8_t, 4096>>> mem;
  std::unordered_map<uint64_t, uint64_t> pmap;  // virtual page -> physical page
  std::unordered_map<uint64_t, std::pair<uint8_t, uint8_t>> faults;  // vpage -> load, store
  std::vector<BusErrRange> buserr;

  std::deque<Result> hist;
  uint64_t hist_base = 0;         // instruction number of hist.front()
  std::vector<uint8_t> base_vrf;  // VRF before instruction hist_base
  Result scratch;

  explicit Impl(const Config& c);
  void reset();

  Decoded decode(uint32_t bits, const Snapshot& s) const;
  Decoded decode_rvv(uint32_t bits, const Snapshot& s) const;
  void execute(const Insn& in, Result& r, bool commit);

  // memory
  uint8_t rd8(uint64_t pa) const;
  void wr8(uint64_t pa, uint8_t v);
  uint64_t translate(uint64_t va) const;
  int bus_error_at(uint64_t pa, bool beat) const;  // response code, 0 if none
};

// Execution context of one instruction (pip_model_exec.cpp, pip_model_mem.cpp).
struct Exec {
  Model::Impl& m;
  const Insn& in;
  const Decoded& d;
  Result& r;
  unsigned sewb = 1;   // SEW in bytes
  int lmul = 0;        // log2 LMUL
  uint64_t vlmax = 0;  // LMUL * VLEN / SEW
  uint64_t vl = 0, vstart = 0;
  bool vma = false, vta = false;
  std::vector<EgWrite> egw;  // pending VRF writes
  std::vector<std::pair<uint64_t, uint8_t>> memw;  // pending memory writes (pa, byte)

  Exec(Model::Impl& mm, const Insn& i, const Decoded& dd, Result& rr) :
      m(mm), in(i), d(dd), r(rr) {}

  uint64_t vget(unsigned reg, uint64_t idx, unsigned eewb) const;
  bool mbit(unsigned reg, uint64_t idx) const;
  bool active(uint64_t i) const { return d.vm || mbit(0, i); }
  void dest_init(Dest& dst, unsigned reg, unsigned eewb, unsigned nregs, uint64_t lo,
                 uint64_t hi) const;
  void dest_commit(const Dest& dst);

  void run();
  void run_elem();
  void run_cmp();
  void run_masklogic();
  void run_red();
  void run_special();
  void run_mem();
};

}  // namespace pip_model

#endif  // PIP_MODEL_INT_H
