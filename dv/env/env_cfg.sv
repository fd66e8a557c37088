// env_cfg: knobs of the top-level environment. A test sets its defaults, then
// apply_plusargs() lets the command line override any of them (+<name>=<value>).
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class env_cfg;
  typedef longint unsigned page_q_t[$];

  // Run control
  int unsigned     seed          = 1;
  longint unsigned max_cycles    = 400000;  // watchdog
  int unsigned     reset_cycles  = 4;
  // Port-only checking (doc/test-plan.rst, "Netlist smoke test"): no probe inside pip_top is
  // read, so the environment runs on a gate-level netlist; the scoreboard then checks what the
  // ports show (resolutions, completions, memory, handshakes), not the VRF writes.
  bit              ports_only    = 0;

  // Host agent
  int unsigned     disp_gap_pct  = 10;  // cycles in which the host offers nothing
  int unsigned     cdly_min      = 0;  // commit delay after the resolution, cycles
  int unsigned     cdly_max      = 6;
  int unsigned     flush_pm      = 0;  // random flush of speculative entries, per mille per cycle
  int unsigned     flush_disp_pm = 0;  // flush of the dispatch tag with a dispatch, per mille
  int unsigned     quiesce_pm    = 0;  // quiesce request start, per mille per cycle
  int unsigned     quiesce_disp  = 0;  // quiesce requests raised with a dispatch (host_driver)
  // Respin corner cases the test must make (comma-separated: flush_load, partial_write,
  // dup_store, sreq_mid; store_buserr, a store bus-error event checked whose address, the first
  // active element of the errored burst, is not the burst's start; test_base::corner_check)
  string           need          = "";
  int unsigned     max_inflight  = 64;  // dispatched, not completed

  // AXI slave agent
  int unsigned     lat_min       = 40;  // first beat / write response, cycles after acceptance
  int unsigned     lat_max       = 200;
  // Write response latency counted from the burst's last W beat (1) instead of its AW
  // handshake (0): a memory that answers a write only some time after it holds the data
  bit              b_after_wlast = 0;
  int unsigned     ar_ready_pct  = 100;
  int unsigned     aw_ready_pct  = 100;
  int unsigned     w_ready_pct   = 100;
  bit              reorder       = 1;  // return bursts of different IDs in random order
  bit              interleave    = 0;  // interleave read beats of different IDs
  int unsigned     err_ranges    = 0;  // random SLVERR/DECERR ranges (whole beats)
  int unsigned     err_beats     = 4;  // beats of a range: 1 .. err_beats

  // Translation agent
  int unsigned     x_ready_pct   = 100;
  int unsigned     x_dly_min     = 1;
  int unsigned     x_dly_max     = 4;
  int unsigned     fault_pages   = 0;  // pages of the data region given a fault
  bit              remap         = 0;  // random VA page -> PA page permutation of the data region
  int unsigned     device_pages  = 0;  // pages of the data region that are not idempotent
  bit              cacheable     = 1;

  // Memory layout of the random programs (virtual = physical unless remapped)
  longint unsigned data_base     = 64'h8000_0000;
  int unsigned     data_pages    = 16;

  // Random program
  int unsigned     n_insns       = 300;
  int unsigned     w_valu        = 60;
  int unsigned     w_load        = 15;
  int unsigned     w_store       = 12;
  int unsigned     w_mask_ldst   = 4;
  int unsigned     w_whole       = 5;
  int unsigned     w_illegal     = 4;
  int unsigned     w_scalar      = 0;  // scalar memory accesses (ordering handshake)
  // Shared arithmetic cluster: ARITH1 (integer multiply, multiply-add, widening multiply,
  // vsmul, divide/remainder; FP divide and square root) and ARITH2 (FP add/sub/mul, min/max,
  // sign injection; fused; widening; compares, classify, merge and moves; conversions;
  // estimates), and scalar F/D/M instructions sent to the scalar arithmetic port
  int unsigned     w_imul        = 0;
  int unsigned     w_imacc       = 0;
  int unsigned     w_iwmul       = 0;
  int unsigned     w_smul        = 0;
  int unsigned     w_idiv        = 0;
  int unsigned     w_fdiv        = 0;
  int unsigned     w_farith      = 0;
  int unsigned     w_ffma        = 0;
  int unsigned     w_fwide       = 0;
  int unsigned     w_fcmp        = 0;
  int unsigned     w_fcvt        = 0;
  int unsigned     w_fest        = 0;
  int unsigned     w_sreq        = 0;
  // Permute and reduction unit: w_perm is the weight of the whole class; the pw_* sub-weights
  // share it out (slides, gathers, vcompress, integer reductions, FP reductions, mask
  // operations, scalar moves); p_perm_chain percent of them come right after an instruction
  // that writes their source (a load, a VALU or a multiply instruction, or a compare for a
  // mask source), so they chain on it, and p_perm_idx percent of the vector gathers right
  // after a VALU instruction that brings their indices into range
  int unsigned     w_perm        = 0;
  int unsigned     pw_slide      = 30;
  int unsigned     pw_gather     = 18;
  int unsigned     pw_compress   = 8;
  int unsigned     pw_red        = 16;
  int unsigned     pw_fred       = 10;
  int unsigned     pw_mask       = 12;
  int unsigned     pw_move       = 6;
  int unsigned     p_perm_chain  = 30;
  int unsigned     p_perm_idx    = 60;
  // Element and fault-only-first accesses: strided (w_stride; p_stride_mis percent with a
  // stride that is not a multiple of the element size), fault-only-first (w_fof; p_fof_edge
  // percent placed so that element 0 or an element k > 0 is the first of a page), indexed
  // (w_index, with index values written just before by VALU instructions)
  int unsigned     w_stride      = 0;
  int unsigned     p_stride_mis  = 4;
  int unsigned     w_fof         = 0;
  int unsigned     p_fof_edge    = 70;
  int unsigned     w_index       = 0;
  // Segment accesses (host_seg_gen): w_seg shared out by sw_* (unit-stride, strided, indexed,
  // fault-only-first); p_seg_store percent stores; p_seg_edge percent with a field of a
  // segment at a page start; p_seg_illegal percent breaking the segment legality rule
  int unsigned     w_seg         = 0;
  int unsigned     sw_unit       = 40;
  int unsigned     sw_stride     = 20;
  int unsigned     sw_index      = 20;
  int unsigned     sw_fof        = 20;
  int unsigned     p_seg_store   = 45;
  int unsigned     p_seg_edge    = 20;
  int unsigned     p_seg_illegal = 10;
  int unsigned     p_badfrm      = 0;  // snapshots with a reserved frm (5..7), percent
  int unsigned     p_fpdata      = 0;  // data words replaced by FP special values, percent
  int unsigned     p_nobox       = 3;  // single-precision scalar operands not NaN-boxed, percent
  int unsigned     p_masked      = 40;  // percent
  int unsigned     p_vstart      = 10;
  int unsigned     p_newvtype    = 30;
  int unsigned     p_dep         = 50;  // a source is a recent destination
  int unsigned     p_misalign    = 2;
  int unsigned     p_cross       = 20;  // memory access across a page boundary
  int unsigned     resets        = 0;  // resets asserted under traffic
  int unsigned     preamble      = 1;  // register initialization: 0 none, 1 loads, 2 VALU moves
  bit              postamble     = 1;  // store every register at the end

  // Scalar arithmetic port: valid gaps, withdrawn offers, liveness bound, operation mix
  int unsigned     sreq_gap_pct  = 30;  // cycles in which a waiting request is not offered
  int unsigned     sreq_drop_pm  = 0;  // offer withdrawn without a handshake, per mille per cycle
  int unsigned     sreq_timeout  = 3000;  // cycles to the handshake and to the response
  int unsigned     sreq_lat_max  = 9;  // handshake to response, pipelined units (0: unchecked)
  int unsigned     sreq_w_fp     = 40;  // add/sub/mul, sgnj, min/max, compares, fclass, fcvt
  int unsigned     sreq_w_fma    = 25;
  int unsigned     sreq_w_mul    = 20;
  int unsigned     sreq_w_div    = 15;  // integer divide/remainder, FP divide and square root

  // Trace-driven mode
  string           trace         = "";  // path prefix: <trace>.trace and <trace>.mem

  // Filled when the environment builds the translation table (not knobs): the virtual page
  // addresses of the data region with a load fault and with a store fault, for generators
  // that aim at them, and, with faulting pages, the page above the data region whose load
  // fault is kept for fault-only-first loads to trim at (0: none)
  page_q_t         ld_flt_pages;
  page_q_t         st_flt_pages;
  longint unsigned fof_trim_page = 0;

  function void apply_plusargs();
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("ports_only=%d", ports_only));
    void'($value$plusargs("disp_gap_pct=%d", disp_gap_pct));
    void'($value$plusargs("cdly_min=%d", cdly_min));
    void'($value$plusargs("cdly_max=%d", cdly_max));
    void'($value$plusargs("flush_pm=%d", flush_pm));
    void'($value$plusargs("flush_disp_pm=%d", flush_disp_pm));
    void'($value$plusargs("quiesce_pm=%d", quiesce_pm));
    void'($value$plusargs("quiesce_disp=%d", quiesce_disp));
    void'($value$plusargs("need=%s", need));
    void'($value$plusargs("max_inflight=%d", max_inflight));
    void'($value$plusargs("lat_min=%d", lat_min));
    void'($value$plusargs("lat_max=%d", lat_max));
    if ($value$plusargs("lat=%d", lat_min)) lat_max = lat_min;
    void'($value$plusargs("b_after_wlast=%d", b_after_wlast));
    void'($value$plusargs("ar_ready_pct=%d", ar_ready_pct));
    void'($value$plusargs("aw_ready_pct=%d", aw_ready_pct));
    void'($value$plusargs("w_ready_pct=%d", w_ready_pct));
    void'($value$plusargs("reorder=%d", reorder));
    void'($value$plusargs("interleave=%d", interleave));
    void'($value$plusargs("err_ranges=%d", err_ranges));
    void'($value$plusargs("err_beats=%d", err_beats));
    if (err_beats == 0) err_beats = 1;
    void'($value$plusargs("x_ready_pct=%d", x_ready_pct));
    void'($value$plusargs("x_dly_min=%d", x_dly_min));
    void'($value$plusargs("x_dly_max=%d", x_dly_max));
    void'($value$plusargs("fault_pages=%d", fault_pages));
    void'($value$plusargs("remap=%d", remap));
    void'($value$plusargs("device_pages=%d", device_pages));
    void'($value$plusargs("cacheable=%d", cacheable));
    void'($value$plusargs("n_insns=%d", n_insns));
    void'($value$plusargs("w_valu=%d", w_valu));
    void'($value$plusargs("w_load=%d", w_load));
    void'($value$plusargs("w_store=%d", w_store));
    void'($value$plusargs("w_mask_ldst=%d", w_mask_ldst));
    void'($value$plusargs("w_whole=%d", w_whole));
    void'($value$plusargs("w_illegal=%d", w_illegal));
    void'($value$plusargs("w_scalar=%d", w_scalar));
    void'($value$plusargs("w_imul=%d", w_imul));
    void'($value$plusargs("w_imacc=%d", w_imacc));
    void'($value$plusargs("w_iwmul=%d", w_iwmul));
    void'($value$plusargs("w_smul=%d", w_smul));
    void'($value$plusargs("w_idiv=%d", w_idiv));
    void'($value$plusargs("w_fdiv=%d", w_fdiv));
    void'($value$plusargs("w_farith=%d", w_farith));
    void'($value$plusargs("w_ffma=%d", w_ffma));
    void'($value$plusargs("w_fwide=%d", w_fwide));
    void'($value$plusargs("w_fcmp=%d", w_fcmp));
    void'($value$plusargs("w_fcvt=%d", w_fcvt));
    void'($value$plusargs("w_fest=%d", w_fest));
    void'($value$plusargs("w_sreq=%d", w_sreq));
    void'($value$plusargs("w_perm=%d", w_perm));
    void'($value$plusargs("pw_slide=%d", pw_slide));
    void'($value$plusargs("pw_gather=%d", pw_gather));
    void'($value$plusargs("pw_compress=%d", pw_compress));
    void'($value$plusargs("pw_red=%d", pw_red));
    void'($value$plusargs("pw_fred=%d", pw_fred));
    void'($value$plusargs("pw_mask=%d", pw_mask));
    void'($value$plusargs("pw_move=%d", pw_move));
    void'($value$plusargs("p_perm_chain=%d", p_perm_chain));
    void'($value$plusargs("p_perm_idx=%d", p_perm_idx));
    void'($value$plusargs("w_stride=%d", w_stride));
    void'($value$plusargs("p_stride_mis=%d", p_stride_mis));
    void'($value$plusargs("w_fof=%d", w_fof));
    void'($value$plusargs("p_fof_edge=%d", p_fof_edge));
    void'($value$plusargs("w_index=%d", w_index));
    void'($value$plusargs("w_seg=%d", w_seg));
    void'($value$plusargs("sw_unit=%d", sw_unit));
    void'($value$plusargs("sw_stride=%d", sw_stride));
    void'($value$plusargs("sw_index=%d", sw_index));
    void'($value$plusargs("sw_fof=%d", sw_fof));
    void'($value$plusargs("p_seg_store=%d", p_seg_store));
    void'($value$plusargs("p_seg_edge=%d", p_seg_edge));
    void'($value$plusargs("p_seg_illegal=%d", p_seg_illegal));
    void'($value$plusargs("p_badfrm=%d", p_badfrm));
    void'($value$plusargs("p_fpdata=%d", p_fpdata));
    void'($value$plusargs("p_nobox=%d", p_nobox));
    void'($value$plusargs("sreq_gap_pct=%d", sreq_gap_pct));
    void'($value$plusargs("sreq_drop_pm=%d", sreq_drop_pm));
    void'($value$plusargs("sreq_timeout=%d", sreq_timeout));
    void'($value$plusargs("sreq_lat_max=%d", sreq_lat_max));
    void'($value$plusargs("sreq_w_fp=%d", sreq_w_fp));
    void'($value$plusargs("sreq_w_fma=%d", sreq_w_fma));
    void'($value$plusargs("sreq_w_mul=%d", sreq_w_mul));
    void'($value$plusargs("sreq_w_div=%d", sreq_w_div));
    void'($value$plusargs("p_masked=%d", p_masked));
    void'($value$plusargs("p_vstart=%d", p_vstart));
    void'($value$plusargs("p_newvtype=%d", p_newvtype));
    void'($value$plusargs("p_dep=%d", p_dep));
    void'($value$plusargs("p_misalign=%d", p_misalign));
    void'($value$plusargs("p_cross=%d", p_cross));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("preamble=%d", preamble));
    void'($value$plusargs("postamble=%d", postamble));
    void'($value$plusargs("trace=%s", trace));
    if ($test$plusargs("verbose")) tb_log::verbose = 1;
  endfunction
endclass : env_cfg
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
