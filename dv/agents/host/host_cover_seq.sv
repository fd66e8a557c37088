// host_cover_seq: a program that walks the instruction tables of host_rand_seq instead of
// drawing from them, for the test plan's cover points: every row of the VALU table and of the
// shared cluster's table (ARITH1, ARITH2), in each of its forms, at every legal (SEW, LMUL)
// pair, with masking and vstart != 0 alternating over the pairs of a row so that every row
// also meets both values of each (the covergroup crosses operation with SEW, with LMUL, with
// masking and with vstart separately). vl is short (2 to 16 elements, at most VLMAX), so that
// the walk of several thousand instructions, divides included, runs in a few hundred thousand
// cycles; policies, vxrm and frm (0..4) are random. A candidate that the reference model's
// decoder finds illegal is dropped (fixed-form rows, operand overlap, FP at SEW 8 or 16);
// its bin is in the test plan's list of bins not hit. Operand registers, scalar operands and
// the preamble (whole-register loads of random memory) are those of host_rand_seq; there is
// no postamble (the scoreboard compares the whole VRF at the end).
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class host_cover_seq extends host_rand_seq;
  int unsigned n_valu;
  int unsigned n_cluster;
  int unsigned n_dropped;
  int unsigned k_row;  // instructions of the current row so far

  function new(env_cfg c, int model_handle);
    super.new(c, model_handle);
  endfunction

  // Snapshot of pair (s, l).
  local function void set_vtype(logic [2:0] s, logic [2:0] l);
    sew  = s;
    lmul = l;
    vma  = 1'($urandom);
    vta  = 1'($urandom);
    vxrm = 2'($urandom);
    frm  = 3'(urange(0, 4));
    vl   = urange(2, 16);
    if (vl > host_isa::vlmax(sew, lmul)) vl = host_isa::vlmax(sew, lmul);
  endfunction

  // vstart of the k-th instruction of a row: nonzero every other pair of instructions.
  local function int unsigned cover_vstart(int unsigned evl);
    if ((k_row / 2) % 2 == 0 || evl < 2) return 0;
    return urange(1, evl - 1);
  endfunction

  local function bit cover_vm(int vm_fix);
    return (vm_fix >= 0) ? 1'(vm_fix) : 1'(k_row % 2 == 0);
  endfunction

  // One instruction of cluster row o in form f3 at the current snapshot, or null.
  local function host_item cluster_insn(crow_t o, logic [2:0] f3, bit vv);
    bit vm = cover_vm(o.vm_fix);
    int unsigned gd, g2, g1;
    host_item it = snap_item(
        o.name,
        host_isa::opv(
            o.f6, f3, vm, o.vs2_zero ? 0 : 8, (o.vs1_fix >= 0) ? o.vs1_fix : 16, 24
        ),
        0,
        0
    );
    if (!legal(it)) return null;
    gd = dec_regs(pip_model_dpi_pkg::DEC_EMUL_VD, dec(pip_model_dpi_pkg::DEC_VD_MASK) != 0);
    g2 = dec_regs(pip_model_dpi_pkg::DEC_EMUL_VS2, dec(pip_model_dpi_pkg::DEC_VS2_MASK) != 0);
    g1 = dec_regs(pip_model_dpi_pkg::DEC_EMUL_VS1, dec(pip_model_dpi_pkg::DEC_VS1_MASK) != 0);
    for (int r = 0; r < 16; r++) begin
      int unsigned vd = pick_reg(gd, o.acc);
      int unsigned vs2 = o.vs2_zero ? 0 : pick_reg(g2);
      int unsigned vs1 = (o.vs1_fix >= 0) ? o.vs1_fix : vv ? pick_reg(g1) : urange(0, 31);
      logic [63:0] opa = '0;
      if (f3 == pip_isa_pkg::F3_OPIVX || f3 == pip_isa_pkg::F3_OPMVX) opa = rand_scalar();
      if (f3 == pip_isa_pkg::F3_OPFVF) opa = rand_fscalar();
      it = snap_item(o.name, host_isa::opv(o.f6, f3, vm, vs2, vs1, vd), opa, 0);
      it.disp.vstart = pip_pkg::pip_vl_t'(cover_vstart(vl));
      // Rows that require vstart = 0 (reductions, vcompress, the mask operations) take the
      // pair with vstart = 0 instead of dropping it, so their (operation, LMUL) bins are hit.
      if (it.disp.vstart != 0 && !legal(it)) it.disp.vstart = '0;
      if (legal(it)) begin
        note_dest(vd);
        return it;
      end
    end
    return null;
  endfunction

  // One instruction of VALU row o in form f3 at the current snapshot, or null.
  local function host_item valu_insn(op_t o, logic [2:0] f3, bit vv);
    bit vm = cover_vm(o.vm_fix);
    int unsigned nr = 1 << (k_row % 4);
    int unsigned gd = (o.vd == SH_NR) ? nr : shape_regs(o.vd);
    int unsigned g2 = (o.vs2 == SH_NR) ? nr : shape_regs(o.vs2);
    int unsigned g1 = o.vs1_mask ? 1 : shape_regs(SH_S);
    for (int r = 0; r < 16; r++) begin
      int unsigned vd = pick_reg(gd, 0);
      int unsigned vs2 = o.vs2_zero ? 0 : pick_reg(g2);
      int unsigned vs1;
      logic [63:0] opa = '0;
      host_item it;
      if (o.vs1_fix >= 0) vs1 = (o.name == "vmvnr") ? nr - 1 : o.vs1_fix;
      else vs1 = vv ? pick_reg(g1) : urange(0, 31);
      if (f3 == pip_isa_pkg::F3_OPIVX || f3 == pip_isa_pkg::F3_OPMVX) opa = rand_scalar();
      it = snap_item(o.name, host_isa::opv(o.f6, f3, vm, vs2, vs1, vd), opa, 0);
      if (o.name == "vmvnr") begin
        it.disp.vl = 0;  // evl = nr * VLEN / SEW, vl is not used
        it.disp.vstart = pip_pkg::pip_vl_t'(cover_vstart(nr * pip_cfg_pkg::VLEN / (8 << sew)));
      end else begin
        it.disp.vstart = pip_pkg::pip_vl_t'(cover_vstart(vl));
      end
      if (legal(it)) begin
        note_dest(vd);
        return it;
      end
    end
    return null;
  endfunction

  // The function-3 field and whether vs1 is a vector register, of form bit b.
  local function logic [2:0] form_code(int unsigned b, output bit vv);
    vv = form_vv(1 << b);
    return form_f3(1 << b);
  endfunction

  // Every form of one row over every legal (SEW, LMUL) pair.
  local function void walk_row(bit cluster, int unsigned idx);
    logic [2:0] lmuls[7] = '{
        pip_isa_pkg::LMUL_1,
        pip_isa_pkg::LMUL_2,
        pip_isa_pkg::LMUL_4,
        pip_isa_pkg::LMUL_8,
        pip_isa_pkg::LMUL_F8,
        pip_isa_pkg::LMUL_F4,
        pip_isa_pkg::LMUL_F2
    };
    int unsigned forms = cluster ? crows[idx].forms : valu.ops[idx].forms;
    k_row = 0;
    for (int unsigned b = 0; b < 7; b++) begin
      bit vv;
      logic [2:0] f3;
      if (!forms[b]) continue;
      f3 = form_code(b, vv);
      for (int unsigned s = 0; s < 4; s++) begin
        foreach (lmuls[li]) begin
          host_item it;
          if (!host_isa::vtype_ok(3'(s), lmuls[li])) continue;
          set_vtype(3'(s), lmuls[li]);
          it = cluster ? cluster_insn(crows[idx], f3, vv) : valu_insn(valu.ops[idx], f3, vv);
          if (it == null) begin
            n_dropped++;
            continue;
          end
          push(it);
          k_row++;
          if (cluster) n_cluster++;
          else n_valu++;
        end
      end
    end
  endfunction

  function void post_randomize();
    // The preamble of host_rand_seq (cfg.n_insns = 0, no postamble), then the walk.
    super.post_randomize();
    n_valu = 0;
    n_cluster = 0;
    n_dropped = 0;
    foreach (valu.ops[i]) walk_row(0, i);
    foreach (crows[i]) walk_row(1, i);
    tb_log::info($sformatf(
                 "cover program: %0d VALU and %0d cluster instructions, %0d %s",
                 n_valu,
                 n_cluster,
                 n_dropped,
                 "illegal candidates dropped"
                 ));
  endfunction
endclass : host_cover_seq
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
