// host_gen_valu: the VALU group of the random program (ARITH0, weight w_valu): the integer,
// fixed-point and mask-logical instructions of pip_valu_op_e in every form (.vv, .vx, .vi and
// the OPM forms), at every SEW and LMUL (fractional included), masked and unmasked, random
// vstart; whole-register moves with 1, 2, 4 or 8 registers. ops is its table (also walked by
// host_cover_seq).
class host_gen_valu extends host_gen;
  host_rand_ctx::op_t ops[$];

  function new(host_rand_ctx c);
    super.new(c);
    build_table();
  endfunction

  local function void op(string name, logic [5:0] f6, int unsigned forms, host_rand_ctx::shape_e vd,
                         host_rand_ctx::shape_e vs2 = host_rand_ctx::SH_S, int vm_fix = -1,
                         logic [4:0] vs1_code = '0, bit has_code = 0, bit vs2_zero = 0,
                         bit vs1_mask = 0);
    host_rand_ctx::op_t o;
    o.name = name;
    o.f6 = f6;
    o.forms = forms;
    o.vd = vd;
    o.vs2 = vs2;
    o.vm_fix = vm_fix;
    o.vs1_fix = has_code ? int'(vs1_code) : -1;
    o.vs2_zero = vs2_zero;
    o.vs1_mask = vs1_mask;
    ops.push_back(o);
  endfunction

  // The ARITH0 instructions of doc/units/dec.rst (table ARITH0), one row per funct6.
  local function void build_table();
    int unsigned i3 = host_rand_ctx::F_VV | host_rand_ctx::F_VX | host_rand_ctx::F_VI;
    int unsigned i2 = host_rand_ctx::F_VV | host_rand_ctx::F_VX;
    int unsigned m2 = host_rand_ctx::F_MVV | host_rand_ctx::F_MVX;
    op("vadd", 6'b000000, i3, host_rand_ctx::SH_S);
    op("vsub", 6'b000010, i2, host_rand_ctx::SH_S);
    op("vrsub", 6'b000011, host_rand_ctx::F_VX | host_rand_ctx::F_VI, host_rand_ctx::SH_S);
    op("vminu", 6'b000100, i2, host_rand_ctx::SH_S);
    op("vmin", 6'b000101, i2, host_rand_ctx::SH_S);
    op("vmaxu", 6'b000110, i2, host_rand_ctx::SH_S);
    op("vmax", 6'b000111, i2, host_rand_ctx::SH_S);
    op("vand", 6'b001001, i3, host_rand_ctx::SH_S);
    op("vor", 6'b001010, i3, host_rand_ctx::SH_S);
    op("vxor", 6'b001011, i3, host_rand_ctx::SH_S);
    op("vadc", 6'b010000, i3, host_rand_ctx::SH_S, host_rand_ctx::SH_S, 0);
    op("vmadc", 6'b010001, i3, host_rand_ctx::SH_M);
    op("vsbc", 6'b010010, i2, host_rand_ctx::SH_S, host_rand_ctx::SH_S, 0);
    op("vmsbc", 6'b010011, i2, host_rand_ctx::SH_M);
    op("vmerge", 6'b010111, i3, host_rand_ctx::SH_S, host_rand_ctx::SH_S, 0);
    op("vmv.v", 6'b010111, i3, host_rand_ctx::SH_S, host_rand_ctx::SH_NONE, 1, '0, 0, 1);
    op("vmseq", 6'b011000, i3, host_rand_ctx::SH_M);
    op("vmsne", 6'b011001, i3, host_rand_ctx::SH_M);
    op("vmsltu", 6'b011010, i2, host_rand_ctx::SH_M);
    op("vmslt", 6'b011011, i2, host_rand_ctx::SH_M);
    op("vmsleu", 6'b011100, i3, host_rand_ctx::SH_M);
    op("vmsle", 6'b011101, i3, host_rand_ctx::SH_M);
    op("vmsgtu", 6'b011110, host_rand_ctx::F_VX | host_rand_ctx::F_VI, host_rand_ctx::SH_M);
    op("vmsgt", 6'b011111, host_rand_ctx::F_VX | host_rand_ctx::F_VI, host_rand_ctx::SH_M);
    op("vsaddu", 6'b100000, i3, host_rand_ctx::SH_S);
    op("vsadd", 6'b100001, i3, host_rand_ctx::SH_S);
    op("vssubu", 6'b100010, i2, host_rand_ctx::SH_S);
    op("vssub", 6'b100011, i2, host_rand_ctx::SH_S);
    op("vsll", 6'b100101, i3, host_rand_ctx::SH_S);
    op("vsrl", 6'b101000, i3, host_rand_ctx::SH_S);
    op("vsra", 6'b101001, i3, host_rand_ctx::SH_S);
    op("vssrl", 6'b101010, i3, host_rand_ctx::SH_S);
    op("vssra", 6'b101011, i3, host_rand_ctx::SH_S);
    op("vnsrl", 6'b101100, i3, host_rand_ctx::SH_S, host_rand_ctx::SH_W);
    op("vnsra", 6'b101101, i3, host_rand_ctx::SH_S, host_rand_ctx::SH_W);
    op("vnclipu", 6'b101110, i3, host_rand_ctx::SH_S, host_rand_ctx::SH_W);
    op("vnclip", 6'b101111, i3, host_rand_ctx::SH_S, host_rand_ctx::SH_W);
    op("vmvnr", 6'b100111, host_rand_ctx::F_VI, host_rand_ctx::SH_NR, host_rand_ctx::SH_NR, 1, '0,
       1);
    op("vaaddu", 6'b001000, m2, host_rand_ctx::SH_S);
    op("vaadd", 6'b001001, m2, host_rand_ctx::SH_S);
    op("vasubu", 6'b001010, m2, host_rand_ctx::SH_S);
    op("vasub", 6'b001011, m2, host_rand_ctx::SH_S);
    op("vwaddu", 6'b110000, m2, host_rand_ctx::SH_W);
    op("vwadd", 6'b110001, m2, host_rand_ctx::SH_W);
    op("vwsubu", 6'b110010, m2, host_rand_ctx::SH_W);
    op("vwsub", 6'b110011, m2, host_rand_ctx::SH_W);
    op("vwaddu.w", 6'b110100, m2, host_rand_ctx::SH_W, host_rand_ctx::SH_W);
    op("vwadd.w", 6'b110101, m2, host_rand_ctx::SH_W, host_rand_ctx::SH_W);
    op("vwsubu.w", 6'b110110, m2, host_rand_ctx::SH_W, host_rand_ctx::SH_W);
    op("vwsub.w", 6'b110111, m2, host_rand_ctx::SH_W, host_rand_ctx::SH_W);
    op("vzext.vf8", 6'b010010, host_rand_ctx::F_MVV, host_rand_ctx::SH_S, host_rand_ctx::SH_F8, -1,
       5'b00010, 1);
    op("vsext.vf8", 6'b010010, host_rand_ctx::F_MVV, host_rand_ctx::SH_S, host_rand_ctx::SH_F8, -1,
       5'b00011, 1);
    op("vzext.vf4", 6'b010010, host_rand_ctx::F_MVV, host_rand_ctx::SH_S, host_rand_ctx::SH_F4, -1,
       5'b00100, 1);
    op("vsext.vf4", 6'b010010, host_rand_ctx::F_MVV, host_rand_ctx::SH_S, host_rand_ctx::SH_F4, -1,
       5'b00101, 1);
    op("vzext.vf2", 6'b010010, host_rand_ctx::F_MVV, host_rand_ctx::SH_S, host_rand_ctx::SH_F2, -1,
       5'b00110, 1);
    op("vsext.vf2", 6'b010010, host_rand_ctx::F_MVV, host_rand_ctx::SH_S, host_rand_ctx::SH_F2, -1,
       5'b00111, 1);
    op("vmandn", 6'b011000, host_rand_ctx::F_MVV, host_rand_ctx::SH_M, host_rand_ctx::SH_M, 1, '0,
       0, 0, 1);
    op("vmand", 6'b011001, host_rand_ctx::F_MVV, host_rand_ctx::SH_M, host_rand_ctx::SH_M, 1, '0, 0,
       0, 1);
    op("vmor", 6'b011010, host_rand_ctx::F_MVV, host_rand_ctx::SH_M, host_rand_ctx::SH_M, 1, '0, 0,
       0, 1);
    op("vmxor", 6'b011011, host_rand_ctx::F_MVV, host_rand_ctx::SH_M, host_rand_ctx::SH_M, 1, '0, 0,
       0, 1);
    op("vmorn", 6'b011100, host_rand_ctx::F_MVV, host_rand_ctx::SH_M, host_rand_ctx::SH_M, 1, '0, 0,
       0, 1);
    op("vmnand", 6'b011101, host_rand_ctx::F_MVV, host_rand_ctx::SH_M, host_rand_ctx::SH_M, 1, '0,
       0, 0, 1);
    op("vmnor", 6'b011110, host_rand_ctx::F_MVV, host_rand_ctx::SH_M, host_rand_ctx::SH_M, 1, '0, 0,
       0, 1);
    op("vmxnor", 6'b011111, host_rand_ctx::F_MVV, host_rand_ctx::SH_M, host_rand_ctx::SH_M, 1, '0,
       0, 0, 1);
    op("vid.v", 6'b010100, host_rand_ctx::F_MVV, host_rand_ctx::SH_S, host_rand_ctx::SH_NONE, -1,
       5'b10001, 1, 1);
    op("vmv.s.x", 6'b010000, host_rand_ctx::F_MVX, host_rand_ctx::SH_ONE, host_rand_ctx::SH_NONE, 1,
       '0, 0, 1);
  endfunction

  function host_item gen();
    for (int attempt = 0; attempt < 64; attempt++) begin
      host_rand_ctx::op_t o = ops[$urandom%ops.size()];
      int unsigned form;
      logic [2:0] f3;
      bit vm;
      int unsigned vd, vs2, vs1, nr;
      logic [63:0] opa = '0;
      host_item it;
      form = host_rand_ctx::pick_form(o.forms);
      f3   = ctx.form_f3(form);
      vm   = ctx.pick_vm(o.vm_fix);
      nr   = 1 << host_rand_ctx::urange(0, 3);
      for (int r = 0; r < 16; r++) begin
        int unsigned gd = (o.vd == host_rand_ctx::SH_NR) ? nr : ctx.shape_regs(o.vd);
        int unsigned g2 = (o.vs2 == host_rand_ctx::SH_NR) ? nr : ctx.shape_regs(o.vs2);
        int unsigned g1 = o.vs1_mask ? 1 : ctx.shape_regs(host_rand_ctx::SH_S);
        vd  = ctx.pick_reg(gd, 0);
        vs2 = o.vs2_zero ? 0 : ctx.pick_reg(g2);
        if (o.vs1_fix >= 0) vs1 = (o.name == "vmvnr") ? nr - 1 : o.vs1_fix;
        else if (form == host_rand_ctx::F_VV || form == host_rand_ctx::F_MVV)
          vs1 = ctx.pick_reg(g1);
        else vs1 = host_rand_ctx::urange(0, 31);  // immediate, or rs1 number (unused)
        if (form == host_rand_ctx::F_VX || form == host_rand_ctx::F_MVX) opa = ctx.rand_scalar();
        it = ctx.snap_item(o.name, host_isa::opv(o.f6, f3, vm, vs2, vs1, vd), opa, 0);
        if (o.name == "vmvnr") begin
          it.disp.vl = 0;  // evl = nr * VLEN / SEW, vl is not used
          it.disp.vstart =
              pip_pkg::pip_vl_t'(ctx.pick_vstart(nr * pip_cfg_pkg::VLEN / (8 << ctx.sew)));
        end else begin
          it.disp.vstart = pip_pkg::pip_vl_t'(ctx.pick_vstart(ctx.vl));
        end
        if (ctx.legal(it)) begin
          ctx.note_dest(vd);
          return it;
        end
      end
    end
    return null;
  endfunction
endclass : host_gen_valu
