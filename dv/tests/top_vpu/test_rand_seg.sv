// test_rand_seg: the constrained-random program of test_rand with segment loads and stores
// (host_seg_gen, knobs w_seg, sw_*, p_seg_*), with the checks of test_rand and the
// scoreboard, plus a count of the resolutions the VPU gives segment accesses (from the host
// interface: a dispatched tag whose instruction has nf != 0 and is not a whole-register
// access): OK, TRIM, illegal-instruction TRAP, and other TRAPs at the first accessed segment
// (vstart) or at a segment k > vstart. The test fails when a scenario it was configured for
// never happened. While the decoder's built set holds no segment class, the generator emits
// only the draws that break the segment legality rule (they must trap) and the test says how
// many legal draws it left out; otherwise every configured kind must have been generated (a
// kind whose class is not built is reported instead), and with faulting pages and page-edge
// placement a segment access must have trapped at k > vstart and a generated fault-only-first
// segment load must have been trimmed. The resolutions are also counted per kind (unit-stride,
// strided, indexed, fault-only-first; from the encoding): a kind in the built set whose legal
// draws were emitted must have executed (an OK or TRIM resolution, or a trap at k > vstart),
// and none of its resolutions may be an illegal-instruction trap unless illegal draws were
// emitted; with faulting pages and page-edge placement a strided segment access must have
// trapped at k > vstart when strided segments were emitted.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_rand_seg extends test_rand;
  int unsigned tag_vstart[int];  // segment accesses dispatched, not yet resolved: vstart
  int unsigned tag_kind[int];  // and their kind (kind_of)
  // Per kind (0 unit-stride, 1 strided, 2 indexed, 3 fault-only-first): executed (OK, TRIM or
  // a trap at k > vstart), illegal-instruction traps, traps at k > vstart
  int unsigned k_exec[4];
  int unsigned k_illegal[4];
  int unsigned k_trapk[4];
  int unsigned n_ok;
  int unsigned n_trim;
  int unsigned n_illegal;
  int unsigned n_trap0;
  int unsigned n_trapk;

  function new();
    super.new();
    name = "rand_seg";
  endfunction

  // A segment load or store: vector width, nf != 0, not a whole-register or mask access.
  static function bit is_seg(logic [31:0] insn);
    logic [6:0] opc = insn[6:0];
    logic [2:0] width = insn[14:12];
    logic [1:0] mop = insn[27:26];
    logic [4:0] umop = insn[24:20];
    if (opc != pip_isa_pkg::OPC_LOAD_FP && opc != pip_isa_pkg::OPC_STORE_FP) return 0;
    if (width != pip_isa_pkg::MW_E8 && width != pip_isa_pkg::MW_E16 &&
        width != pip_isa_pkg::MW_E32 && width != pip_isa_pkg::MW_E64) begin
      return 0;
    end
    if (insn[31:29] == 3'd0) return 0;
    if (mop == pip_isa_pkg::MOP_UNIT &&
        (umop == pip_isa_pkg::UMOP_WHOLE || umop == pip_isa_pkg::UMOP_MASK)) begin
      return 0;
    end
    return 1;
  endfunction

  // Kind of a segment encoding: 0 unit-stride, 1 strided, 2 indexed, 3 fault-only-first.
  static function int unsigned kind_of(logic [31:0] insn);
    logic [1:0] mop = insn[27:26];
    if (mop == pip_isa_pkg::MOP_STRIDED) return 1;
    if (mop == pip_isa_pkg::MOP_IDX_UNORD || mop == pip_isa_pkg::MOP_IDX_ORD) return 2;
    return (insn[24:20] == pip_isa_pkg::UMOP_FOF) ? 3 : 0;
  endfunction

  task automatic watch();
    forever begin
      @(posedge e.cvif.clk);
      if (!e.cvif.rst_n) begin
        tag_vstart.delete();
        tag_kind.delete();
        continue;
      end
      if (e.hvif.resol_valid && tag_vstart.exists(int'(e.hvif.resol.tag))) begin
        pip_pkg::pip_resol_t r = e.hvif.resol;
        int unsigned vs = tag_vstart[int'(r.tag)];
        int unsigned kd = tag_kind[int'(r.tag)];
        case (r.kind)
          pip_pkg::RESOL_OK: begin
            n_ok++;
            k_exec[kd]++;
          end
          pip_pkg::RESOL_TRIM: begin
            n_trim++;
            k_exec[kd]++;
          end
          default: begin
            if (r.cause == pip_isa_pkg::CAUSE_ILLEGAL_INSN) begin
              n_illegal++;
              k_illegal[kd]++;
            end else if (int'(r.elem) > vs) begin
              n_trapk++;
              k_trapk[kd]++;
              k_exec[kd]++;
            end else begin
              n_trap0++;
            end
          end
        endcase
        tag_vstart.delete(int'(r.tag));
        tag_kind.delete(int'(r.tag));
      end
      if (e.hvif.disp_valid && e.hvif.disp_ready && !e.hvif.flush_valid) begin
        if (is_seg(e.hvif.disp.insn)) begin
          tag_vstart[int'(e.hvif.disp_tag)] = int'(e.hvif.disp.vstart);
          tag_kind[int'(e.hvif.disp_tag)]   = kind_of(e.hvif.disp.insn);
        end else begin
          tag_vstart.delete(int'(e.hvif.disp_tag));
          tag_kind.delete(int'(e.hvif.disp_tag));
        end
      end
    end
  endtask

  virtual task body();
    fork
      watch();
    join_none
    super.body();
  endtask

  virtual function string check();
    string why = super.check();
    host_seg_gen g = seq.seg;
    string ks = "rand_seg: generated";
    for (int unsigned k = 0; k < host_seg_gen::NKIND; k++) begin
      for (int unsigned d = 0; d < 2; d++) begin
        if (k == int'(host_seg_gen::SG_FOF) && d == 1) continue;
        ks = {ks, $sformatf(" %s %0d", host_seg_gen::kind_name(k, d[0]), g.n_kind[k][d])};
      end
    end
    tb_log::info({ks, $sformatf(" (fault-only-first: vlseg..ff)")});
    tb_log::info($sformatf(
                 {
                   "rand_seg: NF 2..8 %0d/%0d/%0d/%0d/%0d/%0d/%0d; %0d at a page edge (%0d ",
                   "fault-only-first and %0d strided aimed at a fault past vstart), %0d ",
                   "illegal under the segment rule"
                 },
                 g.n_nf[0],
                 g.n_nf[1],
                 g.n_nf[2],
                 g.n_nf[3],
                 g.n_nf[4],
                 g.n_nf[5],
                 g.n_nf[6],
                 g.n_edge,
                 g.n_fof_aim,
                 g.n_stride_aim,
                 g.n_illegal
                 ));
    tb_log::info($sformatf(
                 {
                   "rand_seg: segment resolutions: %0d OK, %0d TRIM, %0d illegal TRAP, %0d TRAP ",
                   "at vstart, %0d TRAP at k > vstart"
                 },
                 n_ok,
                 n_trim,
                 n_illegal,
                 n_trap0,
                 n_trapk
                 ));
    if (why != "") return why;
    if (cfg.w_seg == 0) return "";
    if (cfg.p_seg_illegal != 0 && g.n_illegal != 0 && n_illegal == 0) begin
      return "no segment access resolved as an illegal instruction";
    end
    if (g.n_legal() == 0 && g.n_unbuilt != 0) begin
      tb_log::info($sformatf(
                   {
                     "rand_seg: no segment class is in the decoder's built set (CLS_BUILT): ",
                     "%0d legal segment draws were not emitted, %0d illegal ones were"
                   },
                   g.n_unbuilt,
                   g.n_illegal
                   ));
      return "";
    end
    if (g.n_legal() == 0) return "no legal segment access was generated";
    begin
      string kn[4] = '{"unit-stride", "strided", "indexed", "fault-only-first"};
      int unsigned sw[4] = '{cfg.sw_unit, cfg.sw_stride, cfg.sw_index, cfg.sw_fof};
      int unsigned got[4];
      int unsigned left[4];
      bit cls[4];
      got[0] = g.n_kind[host_seg_gen::SG_UNIT][0] + g.n_kind[host_seg_gen::SG_UNIT][1];
      got[1] = g.n_kind[host_seg_gen::SG_STRIDE][0] + g.n_kind[host_seg_gen::SG_STRIDE][1];
      got[2] = g.n_kind[host_seg_gen::SG_IDX_UNORD][0] + g.n_kind[host_seg_gen::SG_IDX_UNORD][1] +
          g.n_kind[host_seg_gen::SG_IDX_ORD][0] + g.n_kind[host_seg_gen::SG_IDX_ORD][1];
      got[3] = g.n_kind[host_seg_gen::SG_FOF][0];
      left[0] = g.n_unbuilt_kind[host_seg_gen::SG_UNIT];
      left[1] = g.n_unbuilt_kind[host_seg_gen::SG_STRIDE];
      left[2] = g.n_unbuilt_kind[host_seg_gen::SG_IDX_UNORD] +
          g.n_unbuilt_kind[host_seg_gen::SG_IDX_ORD];
      left[3] = g.n_unbuilt_kind[host_seg_gen::SG_FOF];
      cls[0] = pip_pkg::CLS_BUILT[pip_pkg::CLS_SEGMENT];
      cls[1] = pip_pkg::CLS_BUILT[pip_pkg::CLS_SEG_STRIDED];
      cls[2] = pip_pkg::CLS_BUILT[pip_pkg::CLS_SEG_INDEXED];
      cls[3] = pip_pkg::CLS_BUILT[pip_pkg::CLS_SEGMENT];
      for (int i = 0; i < 4; i++) begin
        tb_log::info($sformatf(
                     "rand_seg: %s: %0d generated, class %0s, %0d executed, %0d %s, %0d %s",
                     kn[i],
                     got[i],
                     cls[i] ? "built" : "not built",
                     k_exec[i],
                     k_illegal[i],
                     "illegal-instruction traps",
                     k_trapk[i],
                     "traps at k > vstart"
                     ));
        if (got[i] != 0 && k_exec[i] == 0) begin
          return $sformatf("no %s segment access executed (%0d generated)", kn[i], got[i]);
        end
        if (got[i] != 0 && g.n_illegal == 0 && k_illegal[i] != 0) begin
          return $sformatf("%0d %s segment accesses resolved as illegal instructions", k_illegal[i],
                           kn[i]);
        end
      end
      if (cfg.fault_pages != 0 && cfg.p_seg_edge != 0 && got[1] != 0 && k_trapk[1] == 0) begin
        return "no strided segment access trapped at a segment k > vstart";
      end
      for (int i = 0; i < 4; i++) begin
        if (sw[i] == 0 || got[i] != 0) continue;
        if (left[i] == 0) return $sformatf("no %s segment access was generated", kn[i]);
        tb_log::info($sformatf(
                     "rand_seg: %s segments are not in the decoder's built set: %0d draws left out",
                     kn[i],
                     left[i]
                     ));
      end
    end
    if (n_ok == 0) return "no segment access resolved OK";
    if (cfg.fault_pages != 0 && cfg.p_seg_edge != 0) begin
      if (n_trapk == 0) return "no segment access trapped at a segment k > vstart";
      if (g.n_kind[host_seg_gen::SG_FOF][0] != 0 && n_trim == 0) begin
        return "no fault-only-first segment load was trimmed";
      end
    end
    return "";
  endfunction
endclass : test_rand_seg
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
