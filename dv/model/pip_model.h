// pip_model.h: C++ reference model of Pipit-VPU (public API).
//
// An architectural model of the vector unit, independent of the RTL. It executes one
// host-dispatched vector instruction at a time, in program order, with the CSR snapshot that
// came with it, on its own vector register file and sparse memory. It implements the
// project's documented choices exactly: whole element-group (EG) writes, agnostic elements
// as all ones inside written EGs, EGs without body elements never written, precise traps at
// element k, fault-only-first trimming, and bus errors that complete the instruction.
// The API is documented in doc/units/model.rst. The DPI-C wrapper is pip_model_dpi.cpp.
#ifndef PIP_MODEL_H
#define PIP_MODEL_H

#include <cstdint>
#include <memory>
#include <vector>

namespace pip_model {

// ------------------------------------------------------------------------------------------
// Configuration
// ------------------------------------------------------------------------------------------
struct Config {
  unsigned vlen = 512;       // bits per vector register: 128 or 512 (any power of 2 >= DLEN)
  unsigned lanes = 4;        // 64-bit lanes: DLEN = 64 * lanes
  unsigned axi_bytes = 32;   // AXI data width in bytes: granularity of errored read beats
  // Instruction classes treated as legal (bit n: class n, InsnClass). Default: every class.
  // Set the decoder's built set to mirror a release step of the RTL.
  uint32_t built_classes = 0x3ffff;
};

// Instruction classes of the decoder's built set (doc/units/dec.rst, "Built classes").
enum InsnClass : uint8_t {
  CLASS_ARITH0 = 0, CLASS_ARITH1 = 1, CLASS_ARITH2 = 2, CLASS_PERM = 3, CLASS_LD_UNIT = 4,
  CLASS_LD_FOF = 5, CLASS_LD_MASK = 6, CLASS_LD_WHOLE = 7, CLASS_LD_STRIDED = 8,
  CLASS_LD_INDEXED = 9, CLASS_ST_UNIT = 10, CLASS_ST_MASK = 11, CLASS_ST_WHOLE = 12,
  CLASS_ST_STRIDED = 13, CLASS_ST_INDEXED = 14, CLASS_SEGMENT = 15,
  CLASS_SEG_STRIDED = 16, CLASS_SEG_INDEXED = 17
};

// ------------------------------------------------------------------------------------------
// Instruction and CSR snapshot, as the host dispatches them
// ------------------------------------------------------------------------------------------
struct Vtype {
  bool vill = false;
  bool vma = false;
  bool vta = false;
  uint8_t vsew = 0;   // vtype.vsew encoding: 0 e8, 1 e16, 2 e32, 3 e64
  uint8_t vlmul = 0;  // vtype.vlmul encoding: 0..3 = 1..8, 5..7 = 1/8..1/2, 4 reserved
};

struct Snapshot {
  Vtype vtype;
  uint64_t vl = 0;
  uint64_t vstart = 0;
  uint8_t frm = 0;
  uint8_t vxrm = 0;
  uint8_t priv = 3;  // effective privilege of memory accesses (carried, not interpreted)
};

struct Insn {
  uint32_t bits = 0;
  uint64_t pc = 0;
  uint64_t opa = 0;  // rs1 or fs1 value (base address of memory accesses)
  uint64_t opb = 0;  // rs2 value (stride of strided accesses)
  Snapshot snap;
};

// Builds a Vtype from the raw vtype CSR value (bit XLEN-1 = vill).
Vtype vtype_from_csr(uint64_t csr);

// ------------------------------------------------------------------------------------------
// Decode and operand shape: the same fields and encodings as pip_pkg::pip_dec_t
// ------------------------------------------------------------------------------------------
enum Unit : uint8_t { UNIT_ARITH0 = 0, UNIT_ARITH1 = 1, UNIT_ARITH2 = 2, UNIT_PERM = 3,
                      UNIT_LSU = 4 };
enum Src1 : uint8_t { SRC1_NONE = 0, SRC1_VREG = 1, SRC1_XREG = 2, SRC1_IMM = 3 };

// ARITH0 operation codes: the order of pip_pkg::pip_valu_op_e.
enum ValuOp : uint8_t {
  VALU_ADD, VALU_SUB, VALU_RSUB, VALU_ADC, VALU_SBC, VALU_MADC, VALU_MSBC, VALU_AND, VALU_OR,
  VALU_XOR, VALU_SLL, VALU_SRL, VALU_SRA, VALU_MSEQ, VALU_MSNE, VALU_MSLTU, VALU_MSLT,
  VALU_MSLEU, VALU_MSLE, VALU_MSGTU, VALU_MSGT, VALU_MINU, VALU_MIN, VALU_MAXU, VALU_MAX,
  VALU_MERGE, VALU_WADDU, VALU_WADD, VALU_WSUBU, VALU_WSUB, VALU_ZEXT, VALU_SEXT, VALU_NSRL,
  VALU_NSRA, VALU_SADDU, VALU_SADD, VALU_SSUBU, VALU_SSUB, VALU_AADDU, VALU_AADD, VALU_ASUBU,
  VALU_ASUB, VALU_SSRL, VALU_SSRA, VALU_NCLIPU, VALU_NCLIP, VALU_MAND, VALU_MNAND, VALU_MANDN,
  VALU_MXOR, VALU_MOR, VALU_MNOR, VALU_MORN, VALU_MXNOR, VALU_ID, VALU_MV_SX, VALU_MV_NR
};

// Operation codes of the other units, numbered as pip_pkg's pip_mul_op_e, pip_fp_op_e (the
// decoder bench compares them).
enum MulOp : uint8_t {  // ARITH1
  MUL_MUL, MUL_MULH, MUL_MULHU, MUL_MULHSU, MUL_WMUL, MUL_WMULU, MUL_WMULSU, MUL_MACC,
  MUL_NMSAC, MUL_MADD, MUL_NMSUB, MUL_WMACC, MUL_WMACCU, MUL_WMACCSU, MUL_WMACCUS, MUL_SMUL,
  MUL_DIV, MUL_DIVU, MUL_REM, MUL_REMU, MUL_FDIV, MUL_FRDIV, MUL_FSQRT
};
enum FpOp : uint8_t {  // ARITH2
  FP_ADD, FP_SUB, FP_RSUB, FP_MUL, FP_MADD, FP_NMADD, FP_MSUB, FP_NMSUB, FP_MACC, FP_NMACC,
  FP_MSAC, FP_NMSAC, FP_WADD, FP_WSUB, FP_WMUL, FP_WMACC, FP_WNMACC, FP_WMSAC, FP_WNMSAC,
  FP_MIN, FP_MAX, FP_SGNJ, FP_SGNJN, FP_SGNJX, FP_MEQ, FP_MNE, FP_MLT, FP_MLE, FP_MGT, FP_MGE,
  FP_CLASS, FP_MERGE, FP_MV_SF, FP_RSQRT7, FP_REC7, FP_CVT_XU_F, FP_CVT_X_F, FP_CVT_RTZ_XU_F,
  FP_CVT_RTZ_X_F, FP_CVT_F_XU, FP_CVT_F_X, FP_WCVT_XU_F, FP_WCVT_X_F, FP_WCVT_RTZ_XU_F,
  FP_WCVT_RTZ_X_F, FP_WCVT_F_XU, FP_WCVT_F_X, FP_WCVT_F_F, FP_NCVT_XU_F, FP_NCVT_X_F,
  FP_NCVT_RTZ_XU_F, FP_NCVT_RTZ_X_F, FP_NCVT_F_XU, FP_NCVT_F_X, FP_NCVT_F_F, FP_NCVT_ROD_F_F
};
enum PermOp : uint8_t {  // PERM
  PERM_SLIDEUP, PERM_SLIDEDOWN, PERM_SLIDE1UP, PERM_SLIDE1DOWN, PERM_FSLIDE1UP,
  PERM_FSLIDE1DOWN, PERM_RGATHER, PERM_RGATHEREI16, PERM_COMPRESS, PERM_REDSUM, PERM_REDAND,
  PERM_REDOR, PERM_REDXOR, PERM_REDMINU, PERM_REDMIN, PERM_REDMAXU, PERM_REDMAX,
  PERM_WREDSUMU, PERM_WREDSUM, PERM_FREDUSUM, PERM_FREDOSUM, PERM_FREDMIN, PERM_FREDMAX,
  PERM_FWREDUSUM, PERM_FWREDOSUM, PERM_CPOP, PERM_FIRST, PERM_MSBF, PERM_MSIF, PERM_MSOF,
  PERM_IOTA, PERM_MV_XS, PERM_FMV_FS
};
enum LsuOp : uint8_t { LSU_LOAD = 0, LSU_STORE = 1 };

struct Decoded {
  // pip_dec_t fields
  bool legal = false;
  uint8_t unit = UNIT_ARITH0;
  uint8_t op = 0;
  bool vm = true;
  uint8_t vd = 0, vs1 = 0, vs2 = 0;
  uint8_t src1 = SRC1_NONE;
  bool vs2_rd = false, vd_rd = false, vd_wr = false;
  bool vd_mask = false, vs1_mask = false, vs2_mask = false, v0_rd = false;
  uint8_t eew_vd = 0, eew_vs1 = 0, eew_vs2 = 0;  // log2 of the element width in bytes
  int8_t emul_vd = 0, emul_vs1 = 0, emul_vs2 = 0;  // log2 EMUL, -3..3
  bool nonseq_vs1 = false, nonseq_vs2 = false;
  uint64_t evl = 0;
  bool vxsat_wr = false, fp = false, xres = false;
  bool mem_store = false;
  uint8_t mem_mop = 0, mem_umop = 0, mem_nf = 0;
  // Model-only information
  bool is_vector = false;  // the bits are a vector instruction at all (OP-V or vector mem)
  uint16_t iop = 0;        // internal operation code
  uint8_t cls = 0;         // internal execution class
  uint8_t iclass = 0;      // InsnClass
  bool rvv_legal = false;  // legal under the specification (before the built-class set)
  uint32_t bits = 0;
};

// ------------------------------------------------------------------------------------------
// Results
// ------------------------------------------------------------------------------------------
enum Cause : uint8_t {
  CAUSE_NONE = 0,  // no trap
  CAUSE_ILLEGAL_INSN = 2,
  CAUSE_LOAD_MISALIGNED = 4,
  CAUSE_LOAD_ACCESS = 5,
  CAUSE_STORE_MISALIGNED = 6,
  CAUSE_STORE_ACCESS = 7,
  CAUSE_LOAD_PAGE_FAULT = 13,
  CAUSE_STORE_PAGE_FAULT = 15
};

// Kind of fault the testbench places on a page (per access direction).
enum Fault : uint8_t { FAULT_NONE = 0, FAULT_PAGE = 1, FAULT_ACCESS = 2 };
// AXI responses for bus-error ranges.
enum Resp : uint8_t { RESP_OKAY = 0, RESP_SLVERR = 2, RESP_DECERR = 3 };

struct EgWrite {
  unsigned reg = 0;
  unsigned eg = 0;
  std::vector<uint64_t> lanes;  // final value of each lane word
};

struct Result {
  uint64_t seq = 0;          // instruction number (0, 1, 2 ... in execution order)
  bool trap = false;         // a trap is reported (illegal, misaligned, page or access fault)
  bool partial = false;      // trap at element k > vstart: elements [vstart, k) executed
  uint8_t cause = CAUSE_NONE;
  uint64_t tval = 0;         // faulting virtual address, or the instruction bits if illegal
  uint64_t elem = 0;         // trap element index k (vstart for an illegal instruction)
  bool vl_trimmed = false;   // fault-only-first: vl trimmed to new_vl, no trap
  uint64_t new_vl = 0;
  uint8_t fflags = 0;
  bool vxsat = false;
  bool xres_valid = false;   // vmv.x.s, vfmv.f.s, vcpop.m, vfirst.m
  uint64_t xres = 0;
  bool bus_error = false;    // an AXI error response happened (instruction completed)
  bool bus_error_write = false;
  uint8_t bus_error_resp = RESP_OKAY;
  uint64_t bus_error_addr = 0;  // physical address of the first errored element (its byte 0)
  // Stores: the physical address of byte 0 of every active body element written (executed
  // before any trap), in element order, and the element size in bytes. A bus response covers
  // a whole burst, so the bench forms a store's bus-error address from these and the errored
  // burst's byte range; bus_error_addr above counts only the element's own bytes.
  std::vector<uint64_t> st_elem_pa;
  unsigned st_elem_bytes = 0;
  std::vector<EgWrite> writes;  // EG words written, in increasing (reg, eg) order
};

// ------------------------------------------------------------------------------------------
// The model
// ------------------------------------------------------------------------------------------
class Model {
 public:
  explicit Model(const Config& cfg = Config());
  ~Model();
  Model(const Model&) = delete;
  Model& operator=(const Model&) = delete;

  const Config& config() const;
  void set_built_classes(uint32_t mask);  // see Config::built_classes
  unsigned dlen() const;         // bits per EG
  unsigned egs_per_reg() const;  // EGs per register
  void reset();                  // VRF to zero, memory, maps, faults, errors and history cleared

  // Vector register file
  uint64_t vreg_word(unsigned reg, unsigned eg, unsigned lane) const;
  void set_vreg_word(unsigned reg, unsigned eg, unsigned lane, uint64_t value);
  uint8_t vreg_byte(unsigned reg, unsigned byte) const;
  void set_vreg_byte(unsigned reg, unsigned byte, uint8_t value);

  // Sparse physical memory (bytes never written read as zero)
  uint8_t mem_read8(uint64_t pa) const;
  void mem_write8(uint64_t pa, uint8_t value);
  uint64_t mem_read64(uint64_t pa) const;  // little-endian, any alignment
  void mem_write64(uint64_t pa, uint64_t value);
  void mem_clear();
  std::vector<uint64_t> mem_pages() const;  // 4 KiB page numbers holding written bytes

  // Translation (virtual = physical unless a page is mapped) and faults (by virtual page)
  void map_page(uint64_t va, uint64_t pa);  // page of va to page of pa
  void unmap_page(uint64_t va);
  void set_page_fault(uint64_t va, Fault load, Fault store);
  void clear_page_faults();
  // Bus errors by physical address range [lo, hi]; resp is RESP_SLVERR or RESP_DECERR.
  void add_bus_error(uint64_t lo, uint64_t hi, Resp resp);
  void clear_bus_errors();

  // Decode, legality and operand shape (no state is read or changed)
  Decoded decode(uint32_t bits, const Snapshot& snap) const;

  // Executes one instruction. commit = false computes the result without changing any state
  // (no history entry either). The returned reference stays valid until the entry is
  // released or the next execute.
  const Result& execute(const Insn& insn, bool commit = true);

  // History of committed results, by instruction number
  uint64_t num_executed() const;
  bool has_result(uint64_t seq) const;
  const Result& result(uint64_t seq) const;
  bool wrote(uint64_t seq, unsigned reg, unsigned eg) const;
  uint64_t expected(uint64_t seq, unsigned reg, unsigned eg, unsigned lane) const;
  void release_before(uint64_t seq);  // forgets results older than seq

  struct Impl;  // opaque implementation (defined in the model's own sources)

 private:
  std::unique_ptr<Impl> p_;
};

}  // namespace pip_model

#endif  // PIP_MODEL_H
