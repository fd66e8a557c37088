// lsu_eseg_test: constrained-random tests of strided and indexed segment loads and stores
// (vlsseg/vssseg, vluxseg/vloxseg/vsuxseg/vsoxseg; LSU specification, "Segment accesses",
// "Strided and indexed segments"). Each test runs the scenario of lsu_test named after it
// (eseg<name> takes the knobs of <name>) with lsu_eseg_seq's segment accesses (every NF 2 .. 8
// and EEW 8 .. 64 in turn, strides of every kind, index patterns with duplicates, ordered and
// unordered stores, masks, vstart, vl = 0) mixed with unit-stride, strided and indexed accesses,
// through every check of the bench: resolutions against the model (the trap segment k and the
// tval of the first faulting field of segment k, partial execution of [vstart, k)), EG
// micro-ops in (j, f) order with the byte enables of each field group, hazard requests, store
// data reads, the transfer shape of every piece (lsu_seg_axi: one INCR burst per segment and
// aligned 16-beat block, a segment inside a beat in one single-beat transfer), W strobes and
// data, VRF writes and the memory image against the model. It fails when the stimulus it exists
// for did not occur (for example because the decoder's built classes do not include
// SEG_STRIDED and SEG_INDEXED):
//   esegs      AXI latency 40..200 and ID reordering, random masks, vstart and vl = 0
//   esegpol    mostly masked, frequent vstart and vtype changes
//   esegbp     random ready on AR/AW/W and the MMU, heavy hold-offs
//   esegerr    SLVERR/DECERR ranges on whole beats: the bus-error address of the first active
//              errored field
//   esegfault  page and access faults on random pages: traps at random segments
//   esegmis    misaligned bases and strides: misaligned segments trap
//   esegflush  random flushes, and segment loads flushed while their reads return
//   esegorder  two data pages: segment accesses order against everything
//   esegdev    device (not idempotent) and non-cacheable pages: pieces read after commit
//   esegreset  reset under traffic (the first program has the segment accesses; the programs
//              after each reset are lsu_env's, without them)
//   esegmix    everything at once
class lsu_eseg_test extends lsu_test;
  lsu_eseg_seq q;

  function new(virtual lsu_if v, virtual tb_clk_if c, virtual tb_axi_if a, virtual tb_xlate_if x);
    super.new(v, c, a, x);
  endfunction

  static function bit handles(string name);
    return base_of(name) != "";
  endfunction

  // The lsu_test scenario that a test takes its knobs from.
  static function string base_of(string name);
    case (name)
      "esegs": return "unit";
      "esegpol": return "policies";
      "esegbp": return "backpres";
      "esegerr": return "buserr";
      "esegfault": return "xfault";
      "esegmis": return "misalign";
      "esegflush": return "flush";
      "esegorder": return "order";
      "esegdev": return "device";
      "esegreset": return "reset";
      "esegmix": return "mixed";
      default: return "";
    endcase
  endfunction

  virtual function void scenario(string name);
    if (!handles(name)) tb_log::finish($sformatf("unknown +test=%s", name));
    super.scenario(base_of(name));
    cfg.n_insns = 300;
    cfg.w_load = 4;
    cfg.w_store = 3;
    cfg.w_mask_ldst = 1;
    cfg.w_whole = 1;
    cfg.w_sld = 1;
    cfg.w_sst = 1;
    cfg.w_fof = 1;
    cfg.w_ild = 1;
    cfg.w_ist = 1;
    if (cfg.p_vstart < 20) cfg.p_vstart = 20;
    cfg.refault_fresh = 1;
    case (name)
      "esegmis": begin
        cfg.p_misalign = 5;
        cfg.p_stride_unal = 30;
      end
      "esegflush": begin
        cfg.cdly_max = 200;
        cfg.flush_rd_pm = 40;
      end
      "esegfault": begin
        cfg.fault_pages = 3;
        cfg.p_cross = 50;
      end
      "esegorder": cfg.p_cross = 50;
      "esegreset": begin
        // The programs after a reset come from lsu_env::rand_program (no segment accesses), so
        // the resets come late enough for the first program's segment stores to be written.
        cfg.reset_at_min = 3000;
        cfg.reset_at_max = 6000;
      end
      default: ;
    endcase
  endfunction

  virtual function host_seq make_program();
    q = new(cfg, env.hdec);
    q.w_ssld = 14;
    q.w_ssst = 10;
    q.w_sild = 10;
    q.w_sist = 8;
    void'($value$plusargs("w_ssld=%d", q.w_ssld));
    void'($value$plusargs("w_ssst=%d", q.w_ssst));
    void'($value$plusargs("w_sild=%d", q.w_sild));
    void'($value$plusargs("w_sist=%d", q.w_sist));
    q.make_seg();
    return q;
  endfunction

  virtual function void report();
    lsu_ctx c = env.ctx;
    string t = cfg.test;
    int unsigned pairs = 0;
    int unsigned n_gen = q.n_ss[0] + q.n_ss[1] + q.n_si[0] + q.n_si[1];
    foreach (q.n_pair[i]) if (q.n_pair[i] != 0) pairs++;
    tb_log::info($sformatf(
                 {
                   "segments: strided %0d loads %0d stores, indexed %0d loads %0d stores (%0d ",
                   "ordered), %0d of 28 (NF, EEW) pairs, %0d at a page edge, %0d refused; stride ",
                   "kinds %0d/%0d/%0d/%0d/%0d/%0d/%0d/%0d; index patterns ",
                   "%0d/%0d/%0d/%0d/%0d/%0d/%0d"
                 },
                 q.n_ss[0],
                 q.n_ss[1],
                 q.n_si[0],
                 q.n_si[1],
                 q.n_si_ord,
                 pairs,
                 q.n_edge,
                 q.n_seg_refused,
                 q.n_stk[0],
                 q.n_stk[1],
                 q.n_stk[2],
                 q.n_stk[3],
                 q.n_stk[4],
                 q.n_stk[5],
                 q.n_stk[6],
                 q.n_stk[7],
                 q.n_six[0],
                 q.n_six[1],
                 q.n_six[2],
                 q.n_six[3],
                 q.n_six[4],
                 q.n_six[5],
                 q.n_six[6]
                 ));
    tb_log::info($sformatf(
                 {
                   "segment pieces: %0d reads, %0d writes (%0d W beats checked), %0d of more than ",
                   "one beat, %0d on device pages; traps %0d (at k > vstart %0d), bus errors %0d"
                 },
                 lsu_seg_axi::n_rd,
                 lsu_seg_axi::n_wr,
                 lsu_seg_axi::n_wbeat,
                 lsu_seg_axi::n_multi,
                 lsu_seg_axi::n_dev,
                 c.n_elem_trap,
                 c.n_partial_k,
                 c.n_buserr
                 ));
    need(n_gen != 0, $sformatf(
         "no strided or indexed segment access generated (%0d refused: %s",
         q.n_seg_refused,
         "SEG_STRIDED and SEG_INDEXED not in the decoder's built set?)"
         ));
    need(q.n_ss[0] != 0 && q.n_ss[1] != 0, "no strided segment load or no strided segment store");
    need(q.n_si[0] != 0 && q.n_si[1] != 0, "no indexed segment load or no indexed segment store");
    need(lsu_seg_axi::n_rd != 0, "no segment piece read");
    need(lsu_seg_axi::n_wr != 0, "no segment piece written");
    need(lsu_seg_axi::n_multi != 0, "no segment piece of more than one beat");
    if (t == "esegs") need(pairs == 28, $sformatf("only %0d of 28 (NF, EEW) pairs", pairs));
    if (t == "esegfault" || t == "esegmis") need(c.n_elem_trap != 0, "no element access trap");
    if (t == "esegfault") need(c.n_partial_k != 0, "no trap at k > vstart");
    if (t == "esegdev") need(lsu_seg_axi::n_dev != 0, "no segment piece on a device page");
    if (t == "esegerr") need(c.n_buserr != 0, "no bus error event");
    if (t == "esegflush")
      need(c.n_killed_rd_elem != 0, "no element load killed with reads in flight");
  endfunction
endclass : lsu_eseg_test
