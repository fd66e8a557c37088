// coverage: functional coverage of the committed instruction stream (test plan, top level):
// operation (VALU, memory access kind, ARITH1, ARITH2, PERM), SEW, LMUL, mask and tail policy,
// masking,
// vstart != 0, and the hazard distance to the nearest older instruction that writes one of
// its sources or its destination. Plain crosses only (Verilator --coverage-user); results
// are read from the coverage database. Segment accesses are also sampled by seg_coverage.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class coverage;
  // Operation: ARITH0 op code 0..56; memory access kinds from 64; ARITH1 op codes from 128
  // (pip_mul_op_e), ARITH2 op codes from 160 (pip_fp_op_e), PERM op codes from 224
  // (pip_perm_op_e, 0..32)
  localparam int unsigned OP_VLE = 64;  // unit-stride load
  localparam int unsigned OP_VSE = 65;  // unit-stride store
  localparam int unsigned OP_VLM = 66;  // mask load
  localparam int unsigned OP_VSM = 67;  // mask store
  localparam int unsigned OP_VLR = 68;  // whole-register load
  localparam int unsigned OP_VSR = 69;  // whole-register store
  localparam int unsigned OP_VLSE = 70;  // strided load
  localparam int unsigned OP_VSSE = 71;  // strided store
  localparam int unsigned OP_VLUXEI = 72;  // indexed-unordered load
  localparam int unsigned OP_VSUXEI = 73;  // indexed-unordered store
  localparam int unsigned OP_VLOXEI = 74;  // indexed-ordered load
  localparam int unsigned OP_VSOXEI = 75;  // indexed-ordered store
  localparam int unsigned OP_VLEFF = 76;  // fault-only-first load
  localparam int unsigned OP_OTHER = 100;
  localparam int unsigned OP_A1 = 128;
  localparam int unsigned OP_A2 = 160;
  localparam int unsigned OP_PERM = 224;
  localparam int unsigned N_PERM_OPS = 33;

  int unsigned op;
  int unsigned sew;
  int unsigned lmul;
  bit vma;
  bit vta;
  bit masked;
  bit vstart_nz;
  int unsigned hz;  // 1..8: distance to the nearest older dependency; 0: none within 8
  int unsigned hz_kind;  // 0 none, 1 RAW, 2 WAW, 3 WAR
  bit [31:0] hist_wr[$];  // registers written by the last 8 committed instructions
  bit [31:0] hist_rd[$];  // registers read by them
  seg_coverage seg;

  covergroup cg_insn;
    cp_op: coverpoint op {
      bins valu[] = {[0 : 56]};
      bins mem[] = {[OP_VLE : OP_VLEFF]};
      bins a1[] = {[OP_A1 : OP_A1 + 22]};
      bins a2[] = {[OP_A2 : OP_A2 + 55]};
      bins perm[] = {[OP_PERM : OP_PERM + N_PERM_OPS - 1]};
    }
    cp_sew: coverpoint sew {bins s[] = {[0 : 3]};}
    cp_lmul: coverpoint lmul {bins l[] = {0, 1, 2, 3, 5, 6, 7};}
    cp_vma: coverpoint vma;
    cp_vta: coverpoint vta;
    cp_masked: coverpoint masked;
    cp_vstart: coverpoint vstart_nz;
    cp_hz: coverpoint hz {bins none = {0}; bins d[] = {[1 : 8]};}
    cp_hz_kind: coverpoint hz_kind {bins k[] = {[0 : 3]};}
    x_op_sew: cross cp_op, cp_sew;
    x_op_lmul: cross cp_op, cp_lmul;
    x_sew_lmul: cross cp_sew, cp_lmul;
    x_policy: cross cp_vma, cp_vta, cp_masked;
    x_op_masked: cross cp_op, cp_masked;
    x_op_vstart: cross cp_op, cp_vstart;
    x_hz: cross cp_hz, cp_hz_kind;
  endgroup

  function new();
    cg_insn = new();
    seg = new();
  endfunction

  static function bit [31:0] group(int unsigned r, int l2);
    bit [31:0] m = '0;
    int unsigned n = (l2 <= 0) ? 1 : (1 << l2);
    for (int unsigned i = 0; i < n && r + i < 32; i++) m[r+i] = 1'b1;
    return m;
  endfunction

  // Memory access kind of the decoded instruction (mop, then umop of unit-stride accesses).
  static function int unsigned mem_kind(int mh);
    bit st = pip_model_dpi_pkg::pip_model_dec(mh, pip_model_dpi_pkg::DEC_MEM_STORE) != 0;
    logic [1:0] mop = 2'(pip_model_dpi_pkg::pip_model_dec(mh, pip_model_dpi_pkg::DEC_MEM_MOP));
    logic [4:0] um = 5'(pip_model_dpi_pkg::pip_model_dec(mh, pip_model_dpi_pkg::DEC_MEM_UMOP));
    case (mop)
      pip_isa_pkg::MOP_STRIDED:   return st ? OP_VSSE : OP_VLSE;
      pip_isa_pkg::MOP_IDX_UNORD: return st ? OP_VSUXEI : OP_VLUXEI;
      pip_isa_pkg::MOP_IDX_ORD:   return st ? OP_VSOXEI : OP_VLOXEI;
      default: begin
        if (um == pip_isa_pkg::UMOP_MASK) return st ? OP_VSM : OP_VLM;
        if (um == pip_isa_pkg::UMOP_WHOLE) return st ? OP_VSR : OP_VLR;
        if (um == pip_isa_pkg::UMOP_FOF) return OP_VLEFF;
        return st ? OP_VSE : OP_VLE;
      end
    endcase
  endfunction

  // Samples one committed instruction; mh is a model handle used as decoder.
  function void sample (int mh, pip_pkg::pip_disp_t d);
    bit [31:0] wr = '0;
    bit [31:0] rd = '0;
    int unsigned unit;
    void'(pip_model_dpi_pkg::pip_model_decode(
        mh, d.insn, int'(d.vtype), longint'(d.vl), longint'(d.vstart), int'(d.frm)
    ));
    if (pip_model_dpi_pkg::pip_model_dec(mh, pip_model_dpi_pkg::DEC_LEGAL) == 0) return;
    unit = int'(pip_model_dpi_pkg::pip_model_dec(mh, pip_model_dpi_pkg::DEC_UNIT));
    if (unit == int'(pip_pkg::UNIT_ARITH0)) begin
      op = int'(pip_model_dpi_pkg::pip_model_dec(mh, pip_model_dpi_pkg::DEC_OP));
    end else if (unit == int'(pip_pkg::UNIT_ARITH1)) begin
      op = OP_A1 + int'(pip_model_dpi_pkg::pip_model_dec(mh, pip_model_dpi_pkg::DEC_OP));
    end else if (unit == int'(pip_pkg::UNIT_ARITH2)) begin
      op = OP_A2 + int'(pip_model_dpi_pkg::pip_model_dec(mh, pip_model_dpi_pkg::DEC_OP));
    end else if (unit == int'(pip_pkg::UNIT_PERM)) begin
      op = OP_PERM + int'(pip_model_dpi_pkg::pip_model_dec(mh, pip_model_dpi_pkg::DEC_OP));
    end else if (unit == int'(pip_pkg::UNIT_LSU)) begin
      op = mem_kind(mh);
      seg.sample(mh, d);
    end else begin
      op = OP_OTHER;
    end
    sew = int'(d.vtype.vsew);
    lmul = int'(d.vtype.vlmul);
    vma = d.vtype.vma;
    vta = d.vtype.vta;
    masked = !d.insn[25];
    vstart_nz = d.vstart != 0;
    if (pip_model_dpi_pkg::pip_model_dec(mh, pip_model_dpi_pkg::DEC_VD_WR) != 0) begin
      wr = group(
          int'(pip_model_dpi_pkg::pip_model_dec(
              mh, pip_model_dpi_pkg::DEC_VD
          )),
          int'(pip_model_dpi_pkg::pip_model_dec(
              mh, pip_model_dpi_pkg::DEC_EMUL_VD))
      );
    end
    if (pip_model_dpi_pkg::pip_model_dec(mh, pip_model_dpi_pkg::DEC_VD_RD) != 0) begin
      rd |= group(
          int'(pip_model_dpi_pkg::pip_model_dec(
              mh, pip_model_dpi_pkg::DEC_VD
          )),
          int'(pip_model_dpi_pkg::pip_model_dec(
              mh, pip_model_dpi_pkg::DEC_EMUL_VD))
      );
    end
    if (pip_model_dpi_pkg::pip_model_dec(mh, pip_model_dpi_pkg::DEC_VS2_RD) != 0) begin
      rd |= group(
          int'(pip_model_dpi_pkg::pip_model_dec(
              mh, pip_model_dpi_pkg::DEC_VS2
          )),
          int'(pip_model_dpi_pkg::pip_model_dec(
              mh, pip_model_dpi_pkg::DEC_EMUL_VS2))
      );
    end
    if (pip_model_dpi_pkg::pip_model_dec(
            mh, pip_model_dpi_pkg::DEC_SRC1
        ) == longint'(pip_pkg::SRC1_VREG)) begin
      rd |= group(
          int'(pip_model_dpi_pkg::pip_model_dec(
              mh, pip_model_dpi_pkg::DEC_VS1
          )),
          int'(pip_model_dpi_pkg::pip_model_dec(
              mh, pip_model_dpi_pkg::DEC_EMUL_VS1))
      );
    end
    if (pip_model_dpi_pkg::pip_model_dec(mh, pip_model_dpi_pkg::DEC_V0_RD) != 0) rd[0] = 1'b1;
    hz = 0;
    hz_kind = 0;
    for (int i = hist_wr.size() - 1; i >= 0; i--) begin
      int unsigned d_hz = hist_wr.size() - i;
      if ((hist_wr[i] & rd) != 0) hz_kind = 1;
      else if ((hist_wr[i] & wr) != 0) hz_kind = 2;
      else if ((hist_rd[i] & wr) != 0) hz_kind = 3;
      if (hz_kind != 0) begin
        hz = d_hz;
        break;
      end
    end
    hist_wr.push_back(wr);
    hist_rd.push_back(rd);
    if (hist_wr.size() > 8) begin
      void'(hist_wr.pop_front());
      void'(hist_rd.pop_front());
    end
    cg_insn.sample();
  endfunction
endclass : coverage
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
