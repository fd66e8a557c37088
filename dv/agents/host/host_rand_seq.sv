// host_rand_seq: constrained-random program over the instructions the RTL builds. Each
// instruction group has its own class, which draws one instruction at the current snapshot:
// host_gen_valu (VALU integer, fixed-point and mask-logical instructions, w_valu),
// host_gen_unit (vle/vse 8..64 and whole-register loads and stores, w_load, w_store,
// w_whole), host_gen_mask (vlm/vsm, w_mask_ldst), host_gen_mul and host_gen_fp (the shared
// cluster's ARITH1 and ARITH2 groups, one weight each: w_imul, w_imacc, w_iwmul, w_smul,
// w_idiv, w_fdiv, w_farith, w_ffma, w_fwide, w_fcmp, w_fcvt, w_fest), host_gen_perm (slides,
// gathers, vcompress, reductions, mask operations, scalar moves; w_perm with sub-weights,
// some chained on a writer of their source), host_gen_stride (strided and indexed accesses,
// w_stride, w_index), host_gen_fof (fault-only-first loads, w_fof), host_seg_gen (segment
// loads and stores, w_seg) and host_gen_ctl (illegal encodings, scalar memory accesses and
// scalar F, D and M instructions for the scalar arithmetic port: w_illegal, w_scalar,
// w_sreq). This class picks among them by the weights, draws a new snapshot with p_newvtype
// percent (random vl, policies, vxrm and frm; p_badfrm percent of the cluster's instructions
// get a reserved frm, which makes those that round illegal), and frames the program with the
// preamble and postamble of host_rand_ctx. The object is randomized once (knobs); the
// instructions are drawn with $urandom in post_randomize. Legality of every candidate is asked
// of the reference model's decoder with the RTL's built classes, so the program is legal
// exactly where intended.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
typedef class host_seg_gen;
class host_rand_seq extends host_rand_ctx;
  host_gen_valu valu;
  host_gen_unit unit;
  host_gen_mask mask;
  host_gen_mul mul;
  host_gen_fp fp;
  host_gen_perm perm;
  host_gen_stride stride;
  host_gen_fof fof;
  host_gen_ctl ctl;
  host_seg_gen seg;  // segment loads and stores (w_seg)

  // Knobs randomized once
  rand int unsigned n;
  rand int unsigned w_valu;
  rand int unsigned w_load;
  rand int unsigned w_store;
  rand int unsigned w_mask_ldst;
  rand int unsigned w_whole;
  rand int unsigned w_illegal;
  rand int unsigned w_scalar;

  constraint c_knobs {
    n inside {[cfg.n_insns * 3 / 4 : cfg.n_insns]};
    w_valu inside {[cfg.w_valu * 3 / 4 : cfg.w_valu]};
    w_load inside {[cfg.w_load * 3 / 4 : cfg.w_load]};
    w_store inside {[cfg.w_store * 3 / 4 : cfg.w_store]};
    w_mask_ldst == cfg.w_mask_ldst;
    w_whole == cfg.w_whole;
    w_illegal == cfg.w_illegal;
    w_scalar == cfg.w_scalar;
  }

  // The group classes that fill the common row table (crows) are built in table order:
  // ARITH1, ARITH2, PERM.
  function new(env_cfg c, int model_handle);
    super.new(c, model_handle);
    valu = new(this);
    unit = new(this);
    mask = new(this);
    mul = new(this);
    fp = new(this);
    perm = new(this);
    stride = new(this);
    fof = new(this);
    ctl = new(this);
    seg = new(this, c);
  endfunction

  // One instruction of the shared cluster's groups, by their weights (pick < cluster_w()).
  function host_item gen_cluster(int unsigned pick);
    for (int unsigned g = 0; g < NCGRP; g++) begin
      if (pick < grp_w(g)) return (g < G_FDIV) ? mul.gen(grp_e'(g)) : fp.gen(grp_e'(g));
      pick -= grp_w(g);
    end
    return null;
  endfunction

  function void post_randomize();
    int unsigned total = w_valu + w_load + w_store + w_mask_ldst + w_whole + w_illegal + w_scalar +
        cfg.w_sreq + cluster_w() + cfg.w_perm + cfg.w_stride + cfg.w_fof + cfg.w_index + cfg.w_seg;
    int unsigned n0;
    int unsigned misses = 0;
    items.delete();
    clear_counts();
    seg.clear();
    frm = '0;
    new_vtype();
    preamble();
    n0 = items.size();
    while (items.size() < n0 + n) begin
      int unsigned pick = $urandom % (total == 0 ? 1 : total);
      host_item it = null;
      if (chance(cfg.p_newvtype)) new_vtype();
      if (pick < w_valu) it = valu.gen();
      else if ((pick -= w_valu) < w_load) it = unit.gen(0);
      else if ((pick -= w_load) < w_store) it = unit.gen(1);
      else if ((pick -= w_store) < w_mask_ldst) it = mask.gen(1'($urandom));
      else if ((pick -= w_mask_ldst) < w_whole) it = unit.gen_whole(1'($urandom));
      else if ((pick -= w_whole) < w_illegal) it = ctl.gen_illegal();
      else if ((pick -= w_illegal) < w_scalar) begin
        ctl.scalar_access();
        continue;
      end else if ((pick -= w_scalar) < cfg.w_sreq) begin
        ctl.scalar_arith();
        continue;
      end else if ((pick -= cfg.w_sreq) < cluster_w()) it = gen_cluster(pick);
      else if ((pick -= cluster_w()) < cfg.w_perm) it = perm.gen_perm_any();
      else if ((pick -= cfg.w_perm) < cfg.w_stride) it = stride.gen_strided(1'($urandom));
      else if ((pick -= cfg.w_stride) < cfg.w_fof) it = fof.gen();
      else if ((pick -= cfg.w_fof) < cfg.w_index) it = stride.gen_indexed(1'($urandom));
      else it = seg.gen();
      if (it != null) begin
        push(it);
        misses = 0;
      end else if (++misses == 2000) begin
        // No candidate was legal for a long time (classes not built): stop here.
        stalled = 1;
        break;
      end
    end
    if (cfg.w_perm != 0 || cfg.w_stride != 0 || cfg.w_fof != 0 || cfg.w_index != 0) begin
      tb_log::info($sformatf(
                   {
                     "program: %0d PERM instructions after a writer of their source, %0d index ",
                     "operands prepared; strides zero/unit/small/beat/page/large/misaligned/",
                     "random %0d/%0d/%0d/%0d/%0d/%0d/%0d/%0d; fault-only-first with element 0 ",
                     "/ k > 0 at a page start %0d/%0d"
                   },
                   n_perm_chain,
                   n_idx_prep,
                   n_stride_kind[SK_ZERO],
                   n_stride_kind[SK_UNIT],
                   n_stride_kind[SK_SMALL],
                   n_stride_kind[SK_BEAT],
                   n_stride_kind[SK_PAGE],
                   n_stride_kind[SK_LARGE],
                   n_stride_kind[SK_MIS],
                   n_stride_kind[SK_RAND],
                   n_fof_edge[0],
                   n_fof_edge[1]
                   ));
    end
    postamble();
  endfunction
endclass : host_rand_seq
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
