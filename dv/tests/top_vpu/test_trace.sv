// test_trace: trace-driven host (use case 1): the committed vector instructions of a Spike
// run (+program=<name>, build/kernels/<config>/<name>.trace, produced by make traces; +trace=
// gives another path prefix) are dispatched with their traced operands and snapshots, the
// program's scalar stores are applied in program order through the ordering handshake, and
// the initial memory image is <name>.mem. Memory outside the trace's RAM region raises access
// faults, as on Spike, so fault-only-first loads trim where Spike trimmed them. The RTL is
// checked against the reference model by the scoreboard (the model is checked against Spike
// on the same trace by the spike_model bench); at the end the memory must also equal Spike's
// final image (<name>.final.mem), unless +spike_mem=0: a program that stores elements left
// agnostic by an earlier instruction stores all ones in the model and the RTL (the project's
// choice) where Spike stores the old values. Every traced instruction executed on Spike, so one
// whose class is not built in this release step (it resolves as an illegal-instruction trap
// and the host drops it) fails the test: the instructions are named by class and encoding.
// Printed figure: cycles from the first dispatch to the last vector completion.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_trace extends test_base;
  // Pages on each side of the RAM region given access faults (model_vs_spike does the same).
  localparam int unsigned OUTSIDE_PAGES = 16;
  // Mismatching memory words reported one by one before the summary.
  localparam int unsigned MAX_MEM_REPORTS = 8;

  string prog_name = "ldst_unit";
  bit spike_mem = 1;  // compare the final memory with Spike's image
  host_trace_seq seq;
  int unsigned n_unbuilt;  // traced instructions of classes not built
  int unsigned n_unbuilt_cls[int unsigned];  // per class
  string unbuilt_list;  // class and encoding of the first few
  bit unbuilt_seen[logic [31:0]];  // encodings listed
  longint unsigned cyc_first_disp;
  longint unsigned cyc_last_vec;
  longint unsigned cyc_last_cpl;

  function new();
    super.new();
    name = "trace";
  endfunction

  virtual function void configure();
    cfg.lat_min = 40;
    cfg.lat_max = 120;
    cfg.max_cycles = 2000000;
    void'($value$plusargs("program=%s", prog_name));
    void'($value$plusargs("spike_mem=%d", spike_mem));
    cfg.trace = $sformatf("build/kernels/%s/%s", pip_cfg_pkg::CFG_NAME, prog_name);
  endfunction

  // Class names of doc/units/dec.rst ("Built classes"), numbered as pip_pkg::CLS_*.
  static function string cls_name(int unsigned c);
    case (c)
      int'(pip_pkg::CLS_ARITH0): return "ARITH0";
      int'(pip_pkg::CLS_ARITH1): return "ARITH1";
      int'(pip_pkg::CLS_ARITH2): return "ARITH2";
      int'(pip_pkg::CLS_PERM): return "PERM";
      int'(pip_pkg::CLS_LD_UNIT): return "LD_UNIT";
      int'(pip_pkg::CLS_LD_FOF): return "LD_FOF";
      int'(pip_pkg::CLS_LD_MASK): return "LD_MASK";
      int'(pip_pkg::CLS_LD_WHOLE): return "LD_WHOLE";
      int'(pip_pkg::CLS_LD_STRIDED): return "LD_STRIDED";
      int'(pip_pkg::CLS_LD_INDEXED): return "LD_INDEXED";
      int'(pip_pkg::CLS_ST_UNIT): return "ST_UNIT";
      int'(pip_pkg::CLS_ST_MASK): return "ST_MASK";
      int'(pip_pkg::CLS_ST_WHOLE): return "ST_WHOLE";
      int'(pip_pkg::CLS_ST_STRIDED): return "ST_STRIDED";
      int'(pip_pkg::CLS_ST_INDEXED): return "ST_INDEXED";
      int'(pip_pkg::CLS_SEGMENT): return "SEGMENT";
      default: return $sformatf("class %0d", c);
    endcase
  endfunction

  // Access faults in both directions on the pages next to the RAM region, in the translation
  // agent and the model alike.
  function void fault_outside_ram();
    longint unsigned first_vpn = seq.mem_base >> 12;
    longint unsigned end_vpn = (seq.mem_base + seq.mem_size) >> 12;
    for (int unsigned p = 0; p < OUTSIDE_PAGES; p++) begin
      longint unsigned vpn[2];
      vpn[0] = end_vpn + longint'(p);
      vpn[1] = first_vpn - 1 - longint'(p);
      foreach (vpn[k]) begin
        e.tbl.fault_ld[vpn[k]] = xlate_table::FAULT_ACCESS;
        e.tbl.fault_st[vpn[k]] = xlate_table::FAULT_ACCESS;
        e.hooks.set_model_fault(vpn[k]);
      end
    end
  endfunction

  // Traced instructions whose class the decoder does not build (decoded by the model with the
  // RTL's built classes); an RVV-illegal one would be a trace or decode error.
  function string find_unbuilt();
    foreach (seq.items[i]) begin
      pip_pkg::pip_dec_t d;
      int unsigned c;
      if (seq.items[i].kind != host_item::VECTOR) continue;
      d = pip_model_dpi_pkg::pip_model_decode_disp(e.hdec, seq.items[i].disp);
      if (d.legal) continue;
      if (pip_model_dpi_pkg::pip_model_dec(e.hdec, pip_model_dpi_pkg::DEC_RVV_LEGAL) == 0) begin
        return $sformatf(
            "traced instruction %h at pc %h is not RVV-legal for the model (Spike executed it)",
            seq.items[i].disp.insn,
            seq.items[i].disp.pc
        );
      end
      c = int'(pip_model_dpi_pkg::pip_model_dec(e.hdec, pip_model_dpi_pkg::DEC_ICLASS));
      if (!n_unbuilt_cls.exists(c)) n_unbuilt_cls[c] = 0;
      if (!unbuilt_seen.exists(seq.items[i].disp.insn) && unbuilt_seen.size() < 6) begin
        unbuilt_seen[seq.items[i].disp.insn] = 1;
        unbuilt_list = {
          unbuilt_list,
          $sformatf(" %s %h (pc %h);", cls_name(c), seq.items[i].disp.insn, seq.items[i].disp.pc)
        };
      end
      n_unbuilt_cls[c]++;
      n_unbuilt++;
    end
    return "";
  endfunction

  virtual function string prepare();
    string why;
    why = e.load_image({cfg.trace, ".mem"});
    if (why != "") return why;
    seq = new({cfg.trace, ".trace"});
    why = seq.load();
    if (why != "") return why;
    fault_outside_ram();
    why = find_unbuilt();
    if (why != "") return why;
    tb_log::info($sformatf(
                 "trace %s: %0d vector instructions, %0d scalar stores, %0d fault-only-first trims",
                 cfg.trace,
                 seq.n_vector,
                 seq.n_scalar,
                 seq.n_fof_trim
                 ));
    if (n_unbuilt != 0) begin
      tb_log::info(
          $sformatf(
          "trace: %0d instructions of classes not built will be dropped:%s", n_unbuilt, unbuilt_list
          ));
    end
    e.host.load(seq);
    return "";
  endfunction

  // The kernel's figure ends at the last vector completion: the stores of the program's scalar
  // reference computation that follow it are host work (ordering handshakes), counted apart.
  virtual task body();
    int unsigned n_exec = seq.n_vector - n_unbuilt;
    while (e.host.n_disp == 0) e.wait_cycles(1);
    cyc_first_disp = e.cyc;
    while (e.host.n_cpl < n_exec && !e.host.idle()) e.wait_cycles(1);
    cyc_last_vec = e.cyc;
    while (!e.host.idle()) e.wait_cycles(1);
    cyc_last_cpl = e.cyc;
    e.wait_idle();
  endtask

  // Final memory against Spike's image: every listed word, and zero everywhere else.
  function string check_final_mem();
    string path = {cfg.trace, ".final.mem"};
    int fd = $fopen(path, "r");
    logic [63:0] a;
    logic [63:0] d;
    logic [63:0] spike_word[longint unsigned];
    longint unsigned b;
    int unsigned n_bad = 0;
    string first = "";
    if (fd == 0) return $sformatf("cannot open Spike's final memory image %s", path);
    while ($fscanf(
        fd, " %h %h", a, d
    ) == 2) begin
      spike_word[a] = d;
    end
    $fclose(fd);
    if (spike_word.size() == 0) return $sformatf("%s: empty image", path);
    foreach (spike_word[w]) begin
      logic [63:0] got;
      for (int j = 0; j < 8; j++) got[8*j+:8] = e.mem.read8(w + longint'(j));
      if (got != spike_word[w]) begin
        if (n_bad < MAX_MEM_REPORTS) begin
          tb_log::info($sformatf("final memory word %h: %h, Spike %h", w, got, spike_word[w]));
        end
        if (n_bad == 0) first = $sformatf("word %h: %h, Spike %h", w, got, spike_word[w]);
        n_bad++;
      end
    end
    if (e.mem.bytes.first(b) != 0) begin
      do begin
        if (!spike_word.exists(b & ~64'd7) && e.mem.bytes[b] != 8'h00) begin
          if (n_bad < MAX_MEM_REPORTS) begin
            tb_log::info($sformatf(
                         "final memory byte %h: %h, Spike wrote nothing there", b, e.mem.bytes[b]));
          end
          if (n_bad == 0) first = $sformatf("byte %h: %h, not in Spike's image", b, e.mem.bytes[b]);
          n_bad++;
        end
      end while (e.mem.bytes.next(
          b
      ) != 0);
    end
    if (n_bad != 0) begin
      return $sformatf("final memory differs from Spike's in %0d places, first %s", n_bad, first);
    end
    return "";
  endfunction

  virtual function string check();
    string why;
    if (e.host.n_commit == 0) return "no traced instruction was committed";
    tb_log::info($sformatf(
                 "trace: %0d committed, %0d dropped as not built", e.host.n_commit, e.host.n_illegal
                 ));
    tb_log::info($sformatf(
                 {
                   "TRACE %s %s: %0d cycles from the first dispatch to the last vector ",
                   "completion, %0d vector instructions; %0d cycles to the end of the host program"
                 },
                 prog_name,
                 pip_cfg_pkg::CFG_NAME,
                 cyc_last_vec - cyc_first_disp,
                 seq.n_vector,
                 cyc_last_cpl - cyc_first_disp
                 ));
    if (n_unbuilt != 0) begin
      string per_cls = "";
      foreach (n_unbuilt_cls[c]) begin
        per_cls = {per_cls, $sformatf(" %s %0d", cls_name(c), n_unbuilt_cls[c])};
      end
      tb_log::error($sformatf(
                    "%0d traced instructions not executed (class not built:%s):%s",
                    n_unbuilt,
                    per_cls,
                    unbuilt_list
                    ));
    end
    if (e.host.n_illegal != n_unbuilt) begin
      tb_log::error($sformatf(
                    "%0d traced instructions resolved as illegal, %0d expected (classes not built)",
                    e.host.n_illegal,
                    n_unbuilt
                    ));
    end
    // The trims themselves are compared with the model by the scoreboard.
    if (seq.n_fof_trim != 0 && e.xl.n_fault == 0) begin
      tb_log::error(
          $sformatf(
          "Spike trimmed %0d fault-only-first loads, but no translation faulted", seq.n_fof_trim));
    end
    if (spike_mem) begin
      why = check_final_mem();
      if (why != "") tb_log::error(why);
    end else begin
      tb_log::info("final memory compared with the model only (+spike_mem=0)");
    end
    return "";
  endfunction
endclass : test_trace
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
