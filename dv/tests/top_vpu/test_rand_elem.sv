// test_rand_elem: the constrained-random program of test_rand for element and
// fault-only-first accesses (host_rand_seq knobs w_stride, w_fof, w_index), with the checks of
// test_rand and the scoreboard, plus a count of the resolutions the VPU shows for these
// accesses (from the host interface: dispatched tag -> access kind): OK, TRIM (a
// fault-only-first load trimmed at element k > 0), and TRAP at element 0 or at k > 0 by
// cause. The test fails when a scenario it was configured for never happened: with w_fof and
// fault_pages, no trimmed fault-only-first load or no fault-only-first trap at element 0;
// with w_stride and p_stride_mis, no misaligned strided trap.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_rand_elem extends test_rand;
  typedef enum int {
    K_OTHER,
    K_STRIDE,
    K_FOF,
    K_INDEX
  } kind_e;

  kind_e tag_kind[int];  // dispatched, not yet resolved
  int unsigned n_ok[4];
  int unsigned n_trim[4];
  int unsigned n_trap0[4];
  int unsigned n_trapk[4];
  int unsigned n_mis[4];  // traps with a misaligned cause

  function new();
    super.new();
    name = "rand_elem";
  endfunction

  static function kind_e kind_of(logic [31:0] insn);
    logic [6:0] opc = insn[6:0];
    logic [2:0] width = insn[14:12];
    logic [1:0] mop = insn[27:26];
    if (opc != pip_isa_pkg::OPC_LOAD_FP && opc != pip_isa_pkg::OPC_STORE_FP) return K_OTHER;
    if (width != pip_isa_pkg::MW_E8 && width != pip_isa_pkg::MW_E16 &&
        width != pip_isa_pkg::MW_E32 && width != pip_isa_pkg::MW_E64) begin
      return K_OTHER;
    end
    if (mop == pip_isa_pkg::MOP_STRIDED) return K_STRIDE;
    if (mop == pip_isa_pkg::MOP_IDX_UNORD || mop == pip_isa_pkg::MOP_IDX_ORD) return K_INDEX;
    if (opc == pip_isa_pkg::OPC_LOAD_FP && insn[24:20] == pip_isa_pkg::UMOP_FOF) return K_FOF;
    return K_OTHER;
  endfunction

  task automatic watch();
    forever begin
      @(posedge e.cvif.clk);
      if (!e.cvif.rst_n) begin
        tag_kind.delete();
        continue;
      end
      if (e.hvif.resol_valid && tag_kind.exists(int'(e.hvif.resol.tag))) begin
        int k = int'(tag_kind[int'(e.hvif.resol.tag)]);
        pip_pkg::pip_resol_t r = e.hvif.resol;
        case (r.kind)
          pip_pkg::RESOL_OK:   n_ok[k]++;
          pip_pkg::RESOL_TRIM: n_trim[k]++;
          default: begin
            if (r.cause == pip_isa_pkg::CAUSE_LOAD_MISALIGNED ||
                r.cause == pip_isa_pkg::CAUSE_STORE_MISALIGNED) begin
              n_mis[k]++;
            end
            if (r.elem == 0) n_trap0[k]++;
            else n_trapk[k]++;
          end
        endcase
        tag_kind.delete(int'(e.hvif.resol.tag));
      end
      if (e.hvif.disp_valid && e.hvif.disp_ready && !e.hvif.flush_valid) begin
        kind_e k = kind_of(e.hvif.disp.insn);
        if (k != K_OTHER) tag_kind[int'(e.hvif.disp_tag)] = k;
        else tag_kind.delete(int'(e.hvif.disp_tag));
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
    string kn[4] = '{"other", "strided", "fault-only-first", "indexed"};
    for (int k = 1; k < 4; k++) begin
      tb_log::info($sformatf(
                   {
                     "rand_elem: %s resolutions: %0d OK, %0d TRIM, %0d TRAP at element 0, ",
                     "%0d TRAP at k > 0 (%0d misaligned)"
                   },
                   kn[k],
                   n_ok[k],
                   n_trim[k],
                   n_trap0[k],
                   n_trapk[k],
                   n_mis[k]
                   ));
    end
    tb_log::info($sformatf(
                 {
                   "rand_elem: host rule after a TRIM: %0d trims committed, %0d with younger ",
                   "instructions flushed, %0d instructions given the trimmed vl"
                 },
                 e.host.n_trim,
                 e.host.n_trim_flush,
                 e.host.n_trim_vl
                 ));
    if (why != "") return why;
    if (cfg.w_fof != 0 && cfg.fault_pages != 0 && n_trim[K_FOF] == 0) begin
      return "no fault-only-first load was trimmed";
    end
    // The host rule (flush and re-dispatch with the trimmed vl) must have been exercised.
    if (n_trim[K_FOF] >= 3 && (e.host.n_trim_flush == 0 || e.host.n_trim_vl == 0)) begin
      return "no TRIM with younger instructions in flight that had to take the trimmed vl";
    end
    if (cfg.w_fof != 0 && cfg.fault_pages != 0 && n_trap0[K_FOF] == 0) begin
      return "no fault-only-first load trapped at element 0";
    end
    if (cfg.w_stride != 0 && cfg.p_stride_mis != 0 && n_mis[K_STRIDE] == 0) begin
      return "no strided access trapped as misaligned";
    end
    return "";
  endfunction
endclass : test_rand_elem
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
