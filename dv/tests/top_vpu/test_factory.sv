// test_factory: the test named by +test=<name>.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_factory;
  static function test_base create(string name);
    test_directed     t_dir;
    test_rand         t_rand;
    test_ctrl         t_ctrl;
    test_clkgate      t_clkgate;
    test_trace        t_trace;
    test_bench_vadd   t_bvadd;
    test_bench_vle    t_bvle;
    test_bench_chain  t_bchain;
    test_directed_fp  t_dirfp;
    test_bench_vfmacc t_bvfmacc;
    test_bench_sfma   t_bsfma;
    test_bench_bank   t_bbank;
    test_perm_ecc     t_permecc;
    test_rand_elem    t_relem;
    test_bench_perm   t_bperm;
    test_bench_red    t_bred;
    test_bench_stride t_bstride;
    test_bench_index  t_bindex;
    test_cover        t_cover;
    test_rand_seg     t_rseg;
    test_bench_seg    t_bseg;
    test_seg_chain    t_segch;
    test_mbist        t_mbist;
    test_scan         t_scan;
    test_fred_noact   t_frednoact;
    test_cg_flush     t_cgflush;
    test_lsu_idle     t_lidle;
    test_lsu_stcpl    t_lstcpl;
    test_lsu_stop     t_lstop;
    test_lsu_lerr     t_llerr;
    case (name)
      "directed": begin
        t_dir = new();
        return t_dir;
      end
      "rand": begin
        t_rand = new();
        return t_rand;
      end
      "mbist": begin
        t_mbist = new();
        return t_mbist;
      end
      "scan": begin
        t_scan = new();
        return t_scan;
      end
      "fred_noact": begin
        t_frednoact = new();
        return t_frednoact;
      end
      "cg_flush": begin
        t_cgflush = new();
        return t_cgflush;
      end
      "ctrl": begin
        t_ctrl = new();
        return t_ctrl;
      end
      "clkgate": begin
        t_clkgate = new();
        return t_clkgate;
      end
      "cover": begin
        t_cover = new();
        return t_cover;
      end
      "trace": begin
        t_trace = new();
        return t_trace;
      end
      "bench_vadd": begin
        t_bvadd = new();
        return t_bvadd;
      end
      "bench_vle": begin
        t_bvle = new();
        return t_bvle;
      end
      "bench_chain": begin
        t_bchain = new();
        return t_bchain;
      end
      "directed_fp": begin
        t_dirfp = new();
        return t_dirfp;
      end
      "bench_vfmacc": begin
        t_bvfmacc = new();
        return t_bvfmacc;
      end
      "bench_sfma": begin
        t_bsfma = new();
        return t_bsfma;
      end
      "bench_bank": begin
        t_bbank = new();
        return t_bbank;
      end
      "rand_elem": begin
        t_relem = new();
        return t_relem;
      end
      "perm_ecc": begin
        t_permecc = new();
        return t_permecc;
      end
      "bench_perm": begin
        t_bperm = new();
        return t_bperm;
      end
      "bench_red": begin
        t_bred = new();
        return t_bred;
      end
      "bench_stride": begin
        t_bstride = new();
        return t_bstride;
      end
      "bench_index": begin
        t_bindex = new();
        return t_bindex;
      end
      "rand_seg": begin
        t_rseg = new();
        return t_rseg;
      end
      "bench_seg": begin
        t_bseg = new();
        return t_bseg;
      end
      "seg_chain": begin
        t_segch = new();
        return t_segch;
      end
      "lsu_idle": begin
        t_lidle = new();
        return t_lidle;
      end
      "lsu_stcpl": begin
        t_lstcpl = new();
        return t_lstcpl;
      end
      "lsu_stop": begin
        t_lstop = new();
        return t_lstop;
      end
      "lsu_lerr": begin
        t_llerr = new();
        return t_llerr;
      end
      "lsu_tagreuse": begin
        test_lsu_tagreuse t = new();
        return t;
      end
      "lsu_tagreuse_kill": begin
        test_lsu_tagreuse_kill t = new();
        return t;
      end
      default: return null;
    endcase
  endfunction
endclass : test_factory
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
