// lsu_index_test: constrained-random tests of indexed accesses. Each test runs the scenario of
// lsu_test named after it (i<name> takes the knobs of <name>) with lsu_rand_seq's indexed loads
// and stores (vluxei/vloxei/vsuxei/vsoxei, index EEW 8..64 at every SEW and LMUL, ordered and
// unordered, index patterns of lsu_rand_seq, each index register loaded by the instruction
// before) mixed with unit-stride, strided and fault-only-first accesses, through every check of
// the bench, and fails when the stimulus it exists for did not occur (for example because the
// decoder's built classes do not include the indexed classes):
//   indexed    AXI latency 40..200 and ID reordering, random masks, vstart and vl = 0
//   ipolicies  mostly masked, frequent vstart and vtype changes
//   ibackpres  random ready on AR/AW/W and the MMU, heavy hold-offs
//   ibuserr    SLVERR/DECERR ranges on whole beats, errored element transfers
//   ifault     page and access faults: precise traps at random elements, partial execution
//   imisal     misaligned elements: precise misaligned traps
//   iflush     random flushes, and indexed loads flushed while their element reads return
//   iorder     two data pages: indexed accesses order against everything
//   idevice    device pages (element order after commit) and non-cacheable pages
//   ireset     reset under traffic
//   imixed     everything at once
class lsu_index_test extends lsu_test;
  function new(virtual lsu_if v, virtual tb_clk_if c, virtual tb_axi_if a, virtual tb_xlate_if x);
    super.new(v, c, a, x);
  endfunction

  static function bit handles(string name);
    return name inside {"indexed", "ipolicies", "ibackpres", "ibuserr", "ifault", "imisal",
                        "iflush", "iorder", "idevice", "ireset", "imixed"};
  endfunction

  // The lsu_test scenario that a test takes its knobs from.
  static function string base_of(string name);
    case (name)
      "indexed": return "unit";
      "ipolicies": return "policies";
      "ibackpres": return "backpres";
      "ibuserr": return "buserr";
      "ifault": return "xfault";
      "imisal": return "misalign";
      "iflush": return "flush";
      "iorder": return "order";
      "idevice": return "device";
      "ireset": return "reset";
      "imixed": return "mixed";
      default: return "";
    endcase
  endfunction

  virtual function void scenario(string name);
    if (!handles(name)) tb_log::finish($sformatf("unknown +test=%s", name));
    super.scenario(base_of(name));
    // Every indexed access waits for the retirement of every older instruction before it
    // reads its indices (doc/units/lsu.rst, "Index reader"), so it drains the pipeline.
    cfg.n_insns = 400;
    cfg.w_load = 5;
    cfg.w_store = 4;
    cfg.w_mask_ldst = 2;
    cfg.w_whole = 1;
    cfg.w_sld = 2;
    cfg.w_sst = 2;
    cfg.w_fof = 1;
    cfg.w_ild = 12;
    cfg.w_ist = 9;
    if (cfg.p_vstart < 20) cfg.p_vstart = 20;
    cfg.refault_fresh = 1;
    case (name)
      "imisal": begin
        cfg.p_misalign = 5;
        cfg.p_stride_unal = 30;
      end
      "iflush": begin
        cfg.w_store = 1;
        cfg.w_sst = 0;
        cfg.w_ist = 3;
        cfg.cdly_max = 200;
        cfg.flush_rd_pm = 40;
      end
      "ifault": cfg.fault_pages = 3;
      "ireset": cfg.n_insns = 300;
      "imixed": cfg.n_insns = 450;
      default:  ;
    endcase
  endfunction

  virtual function void report();
    lsu_ctx c = env.ctx;
    string  t = cfg.test;
    need(env.n_gen_ild + env.n_gen_ist != 0, $sformatf(
         "no indexed access generated (%0d refused: %s",
         env.n_gen_refused,
         "indexed classes not in the decoder's built set?)"
         ));
    need(c.n_ix_rd != 0, "no index read");
    need(c.n_ix_nar != 0, "no indexed element read");
    need(c.n_ix_naw != 0, "no indexed element write");
    if (t == "ifault" || t == "imisal") need(c.n_ix_trap != 0, "no indexed trap");
    if (t == "ifault") need(c.n_partial_k != 0, "no trap at k > vstart");
    if (t == "idevice") need(c.n_nar_dev != 0, "no element read of a device page");
    if (t == "ibuserr") need(c.n_buserr != 0, "no bus error event");
    if (t == "iflush") need(c.n_killed_rd_elem != 0, "no element load killed with reads in flight");
  endfunction
endclass : lsu_index_test
