// seg_coverage: functional coverage of the committed segment loads and stores (test plan,
// top level, "Segment accesses"), sampled by coverage for every committed legal memory
// instruction with nf != 0 that is not a whole-register access: NF (2 .. 8), EEW of the
// fields (the index EEW of indexed accesses is not the field width: data EEW = SEW), kind and
// direction (unit-stride, strided, indexed unordered, indexed ordered loads and stores,
// fault-only-first loads), EMUL of a field group, masked, vstart != 0; crosses NF x EEW x kind,
// NF x EMUL (NF x EMUL above 8 is illegal), kind x masked, kind x vstart. Plain crosses only
// (Verilator --coverage-user); results are read from the coverage database. Only instructions
// the decoder accepts are sampled (coverage::sample returns for every other one). EMUL is
// sampled as emul + 3, so that bin m[i] is EMUL 2^(i - 3) (the test plan's bin names) with
// non-negative bin values only.
// The linter's usage analysis does not follow class members that are read or written through
// object handles: its unused/undriven warnings are waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class seg_coverage;
  // Kinds: 0 unit load, 1 unit store, 2 strided load, 3 strided store, 4 indexed-unordered
  // load, 5 indexed-unordered store, 6 indexed-ordered load, 7 indexed-ordered store,
  // 8 fault-only-first load
  localparam int unsigned K_FOF = 8;

  int unsigned nf;
  int unsigned eew;  // log2 bytes
  int unsigned kind;
  int emul;  // log2 EMUL of one field group, -3 .. 3
  int unsigned emul_bin;  // emul + 3: 0 .. 6 for EMUL 1/8 .. 8 (bins of non-negative values)
  bit masked;
  bit vstart_nz;

  covergroup cg_seg;
    cp_nf: coverpoint nf {bins n[] = {[2 : 8]};}
    cp_eew: coverpoint eew {bins e[] = {[0 : 3]};}
    cp_kind: coverpoint kind {bins k[] = {[0 : K_FOF]};}
    cp_emul: coverpoint emul_bin {bins m[] = {[0 : 6]};}
    cp_masked: coverpoint masked;
    cp_vstart: coverpoint vstart_nz;
    x_nf_eew_kind: cross cp_nf, cp_eew, cp_kind;
    x_nf_emul: cross cp_nf, cp_emul;
    x_kind_masked: cross cp_kind, cp_masked;
    x_kind_vstart: cross cp_kind, cp_vstart;
  endgroup

  function new();
    cg_seg = new();
  endfunction

  // Samples the instruction last decoded by model handle mh (legal, LSU), dispatched as d.
  function void sample (int mh, pip_pkg::pip_disp_t d);
    bit st = pip_model_dpi_pkg::pip_model_dec(mh, pip_model_dpi_pkg::DEC_MEM_STORE) != 0;
    logic [1:0] mop = 2'(pip_model_dpi_pkg::pip_model_dec(mh, pip_model_dpi_pkg::DEC_MEM_MOP));
    logic [4:0] um = 5'(pip_model_dpi_pkg::pip_model_dec(mh, pip_model_dpi_pkg::DEC_MEM_UMOP));
    int unsigned n = int'(pip_model_dpi_pkg::pip_model_dec(mh, pip_model_dpi_pkg::DEC_MEM_NF));
    if (n == 0) return;
    if (mop == pip_isa_pkg::MOP_UNIT && (um == pip_isa_pkg::UMOP_WHOLE ||
                                        um == pip_isa_pkg::UMOP_MASK)) begin
      return;
    end
    nf = n + 1;
    eew = int'(pip_model_dpi_pkg::pip_model_dec(mh, pip_model_dpi_pkg::DEC_EEW_VD));
    emul = int'(pip_model_dpi_pkg::pip_model_dec(mh, pip_model_dpi_pkg::DEC_EMUL_VD));
    emul_bin = int'(emul + 3);
    case (mop)
      pip_isa_pkg::MOP_STRIDED:   kind = st ? 3 : 2;
      pip_isa_pkg::MOP_IDX_UNORD: kind = st ? 5 : 4;
      pip_isa_pkg::MOP_IDX_ORD:   kind = st ? 7 : 6;
      default:                    kind = (um == pip_isa_pkg::UMOP_FOF) ? K_FOF : (st ? 1 : 0);
    endcase
    masked = !d.insn[25];
    vstart_nz = d.vstart != 0;
    cg_seg.sample();
  endfunction
endclass : seg_coverage
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
