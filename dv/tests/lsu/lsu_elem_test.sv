// lsu_elem_test: constrained-random tests of strided and fault-only-first accesses. Each
// test runs the scenario of lsu_test named after it (s<name> takes the knobs of <name>) with
// lsu_rand_seq's strided loads and stores (vlse/vsse 8..64; strides 0, EEW, -EEW, small and
// large multiples, larger than a page in both directions, not a multiple of EEW) and
// fault-only-first loads mixed into the unit-stride program, through every check of the
// bench, and fails when the stimulus it exists for did not occur (for example because the
// decoder's built classes do not include the access type):
//   strided    AXI latency 40..200 and ID reordering, random masks, vstart and vl = 0
//   spolicies  mostly masked, frequent vstart and vtype changes
//   sbackpres  random ready on AR/AW/W and the MMU, heavy hold-offs
//   sbuserr    SLVERR/DECERR ranges on whole beats, errored element transfers
//   sfault     page and access faults: precise traps at random elements, partial execution
//   smisal     strides that are not a multiple of EEW, misaligned bases: misaligned traps
//   sflush     random flushes while element reads are returning
//   sflushrd   also strided loads flushed while their element reads return (4 % per cycle)
//   sorder     two data pages: element accesses order against everything
//   sdevice    device pages (element order after commit) and non-cacheable pages
//   sreset     reset under traffic
//   smixed     everything at once
//   fof        vle<eew>ff.v over faulting pages: traps at element 0, trims at k > 0
//   fofmixed   vle<eew>ff.v in the mixed scenario (bus errors: no trim)
class lsu_elem_test extends lsu_test;
  function new(virtual lsu_if v, virtual tb_clk_if c, virtual tb_axi_if a, virtual tb_xlate_if x);
    super.new(v, c, a, x);
  endfunction

  static function bit handles(string name);
    return name inside {"strided", "spolicies", "sbackpres", "sbuserr", "sfault", "smisal",
                        "sflush", "sflushrd", "sorder", "sdevice", "sreset", "smixed", "fof",
                        "fofmixed"};
  endfunction

  // The lsu_test scenario that a test takes its knobs from.
  static function string base_of(string name);
    case (name)
      "strided": return "unit";
      "spolicies": return "policies";
      "sbackpres": return "backpres";
      "sbuserr": return "buserr";
      "sfault": return "xfault";
      "smisal": return "misalign";
      "sflush", "sflushrd": return "flush";
      "sorder": return "order";
      "sdevice": return "device";
      "sreset": return "reset";
      "smixed": return "mixed";
      "fof": return "xfault";
      "fofmixed": return "mixed";
      default: return "";
    endcase
  endfunction

  virtual function void scenario(string name);
    if (!handles(name)) tb_log::finish($sformatf("unknown +test=%s", name));
    super.scenario(base_of(name));
    cfg.n_insns = 400;
    cfg.w_load = 6;
    cfg.w_store = 5;
    cfg.w_mask_ldst = 2;
    cfg.w_whole = 2;
    cfg.w_sld = 14;
    cfg.w_sst = 10;
    cfg.w_fof = 3;
    if (cfg.p_vstart < 20) cfg.p_vstart = 20;
    cfg.refault_fresh = 1;
    case (name)
      "smisal": begin
        cfg.p_misalign = 10;
        cfg.p_stride_unal = 30;
      end
      "sflush": begin
        // Element loads wait for every older store's write responses before they read: few
        // stores and late commits leave their reads in flight when they are flushed.
        cfg.w_sst = 2;
        cfg.w_store = 2;
        cfg.cdly_max = 200;
      end
      "sflushrd": cfg.flush_rd_pm = 40;
      "fof", "fofmixed": begin
        cfg.fault_pages = 4;
        cfg.w_sld = 3;
        cfg.w_sst = 3;
        cfg.w_fof = 24;
        cfg.p_cross = 50;
        cfg.p_vstart = 25;
      end
      default: ;
    endcase
  endfunction

  virtual function void report();
    lsu_ctx c = env.ctx;
    string  t = cfg.test;
    if (cfg.w_sld + cfg.w_sst != 0) begin
      need(env.n_gen_sld + env.n_gen_sst != 0, $sformatf(
           "no strided access generated (%0d refused: %s",
           env.n_gen_refused,
           "strided classes not in the decoder's built set?)"
           ));
      need(cfg.w_sld == 0 || c.n_nar != 0, "no element read");
      need(cfg.w_sst == 0 || c.n_naw != 0, "no element write");
    end
    if (cfg.w_fof != 0) begin
      need(env.n_gen_fof != 0, $sformatf(
           "no vleff generated (%0d refused: %s",
           env.n_gen_refused,
           "fault-only-first class not in the decoder's built set?)"
           ));
    end
    if (t == "fof" || t == "fofmixed") need(c.n_trim != 0, "no fault-only-first trim");
    if (t == "fof") need(c.n_fof_trap != 0, "no fault-only-first trap at element 0");
    if (t == "sfault" || t == "smisal") need(c.n_elem_trap != 0, "no strided trap");
    if (t == "sfault") need(c.n_partial_k != 0, "no trap at k > vstart");
    if (t == "sdevice") need(c.n_nar_dev != 0, "no element read of a device page");
    if (t == "sbuserr") need(c.n_buserr != 0, "no bus error event");
    if (t == "sflush" || t == "sflushrd")
      need(c.n_killed_rd_elem != 0, "no strided load killed with reads in flight");
  endfunction
endclass : lsu_elem_test
