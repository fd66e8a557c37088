// perm_gen: random PERM instructions for the permute-unit bench, on the sequencer bench's
// generator (register, vl and vstart pickers). Every operation of pip_perm_op_e is drawn
// (slides .vx/.vi, vslide1up/down, vfslide1up/down, vrgather .vv/.vx/.vi, vrgatherei16,
// vcompress, the integer, widening and FP reductions, vcpop, vfirst, vmsbf/vmsif/vmsof,
// viota, vmv.x.s, vfmv.f.s; RISC-V "V" Vector Extension 1.0, sections 14 to 16) at a random
// legal SEW and LMUL (fractional included), masked or not, both policies, with slide offsets
// and scalar indices of 0, small, around vl and VLMAX, beyond VLEN and near 2^64, FP scalars
// NaN-boxed or not, and the five rounding modes. The reference model decodes each candidate;
// only legal PERM instructions are kept. shaped_word() fills the register groups that other-
// unit loads write before an instruction: index values in and out of range, FP special
// values, sparse, empty and full masks.
class perm_gen extends seq_gen;
  localparam int VLEN = int'(pip_cfg_pkg::VLEN);
  localparam int NOPS = int'(pip_pkg::PERM_FMV_FS) + 1;

  int unsigned n_perm_tries;

  function new(int model);
    super.new(model);
  endfunction

  function bit is_fp(pip_pkg::pip_perm_op_e op);
    return op inside {pip_pkg::PERM_FSLIDE1UP, pip_pkg::PERM_FSLIDE1DOWN, pip_pkg::PERM_FREDUSUM,
                      pip_pkg::PERM_FREDOSUM, pip_pkg::PERM_FREDMIN, pip_pkg::PERM_FREDMAX,
                      pip_pkg::PERM_FWREDUSUM, pip_pkg::PERM_FWREDOSUM, pip_pkg::PERM_FMV_FS};
  endfunction

  // The encoding of op with the given fields; f3 chooses the .vv/.vx/.vi form where the
  // operation has several.
  function logic [31:0] encode(pip_pkg::pip_perm_op_e op, bit vm, logic [4:0] vd, logic [4:0] vs2,
                               logic [4:0] vs1, int form);
    logic [5:0] f6;
    logic [2:0] f3;
    f6 = '0;
    f3 = pip_isa_pkg::F3_OPMVV;
    case (op)
      pip_pkg::PERM_SLIDEUP, pip_pkg::PERM_SLIDEDOWN: begin
        f6 = (op == pip_pkg::PERM_SLIDEUP) ? pip_isa_pkg::F6_VSLIDEUP : pip_isa_pkg::F6_VSLIDEDOWN;
        f3 = (form == 0) ? pip_isa_pkg::F3_OPIVX : pip_isa_pkg::F3_OPIVI;
      end
      pip_pkg::PERM_SLIDE1UP: {f6, f3} = {pip_isa_pkg::F6_VSLIDE1UP, pip_isa_pkg::F3_OPMVX};
      pip_pkg::PERM_SLIDE1DOWN: {f6, f3} = {pip_isa_pkg::F6_VSLIDE1DOWN, pip_isa_pkg::F3_OPMVX};
      pip_pkg::PERM_FSLIDE1UP: {f6, f3} = {pip_isa_pkg::F6_VFSLIDE1UP, pip_isa_pkg::F3_OPFVF};
      pip_pkg::PERM_FSLIDE1DOWN: begin
        {f6, f3} = {pip_isa_pkg::F6_VFSLIDE1DOWN, pip_isa_pkg::F3_OPFVF};
      end
      pip_pkg::PERM_RGATHER: begin
        f6 = pip_isa_pkg::F6_VRGATHER;
        f3 = (form == 0) ? pip_isa_pkg::F3_OPIVV :
            ((form == 1) ? pip_isa_pkg::F3_OPIVX : pip_isa_pkg::F3_OPIVI);
      end
      pip_pkg::PERM_RGATHEREI16: {f6, f3} = {pip_isa_pkg::F6_VSLIDEUP, pip_isa_pkg::F3_OPIVV};
      pip_pkg::PERM_COMPRESS: {f6, f3} = {pip_isa_pkg::F6_VCOMPRESS, pip_isa_pkg::F3_OPMVV};
      pip_pkg::PERM_WREDSUMU: {f6, f3} = {pip_isa_pkg::F6_VWREDSUMU, pip_isa_pkg::F3_OPIVV};
      pip_pkg::PERM_WREDSUM: {f6, f3} = {pip_isa_pkg::F6_VWREDSUM, pip_isa_pkg::F3_OPIVV};
      pip_pkg::PERM_FREDUSUM: {f6, f3} = {pip_isa_pkg::F6_VFREDUSUM, pip_isa_pkg::F3_OPFVV};
      pip_pkg::PERM_FREDOSUM: {f6, f3} = {pip_isa_pkg::F6_VFREDOSUM, pip_isa_pkg::F3_OPFVV};
      pip_pkg::PERM_FREDMIN: {f6, f3} = {pip_isa_pkg::F6_VFREDMIN, pip_isa_pkg::F3_OPFVV};
      pip_pkg::PERM_FREDMAX: {f6, f3} = {pip_isa_pkg::F6_VFREDMAX, pip_isa_pkg::F3_OPFVV};
      pip_pkg::PERM_FWREDUSUM: {f6, f3} = {pip_isa_pkg::F6_VFWREDUSUM, pip_isa_pkg::F3_OPFVV};
      pip_pkg::PERM_FWREDOSUM: {f6, f3} = {pip_isa_pkg::F6_VFWREDOSUM, pip_isa_pkg::F3_OPFVV};
      pip_pkg::PERM_CPOP, pip_pkg::PERM_FIRST, pip_pkg::PERM_MV_XS: begin
        {f6, f3} = {pip_isa_pkg::F6_VWXUNARY0, pip_isa_pkg::F3_OPMVV};
        vs1 = (op == pip_pkg::PERM_CPOP) ? pip_isa_pkg::WXU_VCPOP :
            ((op == pip_pkg::PERM_FIRST) ? pip_isa_pkg::WXU_VFIRST :
                                                 pip_isa_pkg::WXU_VMV_X_S);
      end
      pip_pkg::PERM_MSBF, pip_pkg::PERM_MSIF, pip_pkg::PERM_MSOF, pip_pkg::PERM_IOTA: begin
        {f6, f3} = {pip_isa_pkg::F6_VMUNARY0, pip_isa_pkg::F3_OPMVV};
        case (op)
          pip_pkg::PERM_MSBF: vs1 = pip_isa_pkg::MU_VMSBF;
          pip_pkg::PERM_MSIF: vs1 = pip_isa_pkg::MU_VMSIF;
          pip_pkg::PERM_MSOF: vs1 = pip_isa_pkg::MU_VMSOF;
          default: vs1 = pip_isa_pkg::MU_VIOTA;
        endcase
      end
      pip_pkg::PERM_FMV_FS: begin
        {f6, f3} = {pip_isa_pkg::F6_VWFUNARY0, pip_isa_pkg::F3_OPFVV};
        vs1 = '0;
      end
      default: begin
        // vredsum .. vredmax: funct6 0 .. 7 of OPMVV
        f6 = 6'(int'(op) - int'(pip_pkg::PERM_REDSUM));
        f3 = pip_isa_pkg::F3_OPMVV;
      end
    endcase
    return {f6, vm, vs2, vs1, f3, vd, pip_isa_pkg::OPC_OP_V};
  endfunction

  // A slide offset or scalar index: 0, small, around vl and VLMAX, up to VLEN, beyond VLEN,
  // and values with the upper bits set.
  function logic [63:0] pick_offset(int vl, int vlmax);
    case ($urandom_range(
        11
    ))
      0: return 64'd0;
      1, 2: return 64'($urandom_range(3));
      3: return 64'($urandom_range((vlmax > 1) ? vlmax - 1 : 1));
      4: return 64'(vl);
      5: begin
        int v;
        v = vl + int'($urandom_range(2));
        return 64'(v);
      end
      6: begin
        int v;
        v = vlmax - 1 + int'($urandom_range(2));
        return 64'(v);
      end
      7: return 64'($urandom_range(vlmax, VLEN));
      8: return 64'(VLEN + $urandom_range(1, 300));
      9: return {1'b1, 63'($urandom_range(vlmax))};
      10: return '1;
      default: return {32'($urandom_range(1, 3)), 32'($urandom_range(vlmax))};
    endcase
  endfunction

  // A legal PERM instruction; force_op >= 0 selects the operation, force_lm in -3..3 the
  // LMUL (log2). A forced (operation, LMUL) pair that no draw of the other fields makes legal
  // within FORCE_TRIES candidates is given up: the draw is then free.
  localparam int unsigned FORCE_TRIES = 500;

  function void next_perm(input int force_op, output pip_pkg::pip_disp_t d,
                          output pip_pkg::pip_dec_t dec, input int force_lm = 99);
    int unsigned tries = 0;
    forever begin
      pip_pkg::pip_perm_op_e op;
      int sew;
      int lo;
      int hi;
      int lm;
      int vlmax;
      int epe;
      int align;
      int form;
      int v;
      bit vm;
      logic [4:0] vd;
      logic [4:0] vs2;
      logic [4:0] vs1;
      n_perm_tries++;
      if (++tries > FORCE_TRIES) begin
        force_op = -1;
        force_lm = 99;
      end
      op = pip_pkg::pip_perm_op_e'(7'((force_op >= 0) ? force_op : $urandom_range(NOPS - 1)));
      d  = '0;
      case ((force_lm >= -3 && force_lm <= 3) ? force_lm + 3 : $urandom_range(
          6
      ))
        0: d.vtype.vlmul = pip_isa_pkg::LMUL_F8;
        1: d.vtype.vlmul = pip_isa_pkg::LMUL_F4;
        2: d.vtype.vlmul = pip_isa_pkg::LMUL_F2;
        3: d.vtype.vlmul = pip_isa_pkg::LMUL_1;
        4: d.vtype.vlmul = pip_isa_pkg::LMUL_2;
        5: d.vtype.vlmul = pip_isa_pkg::LMUL_4;
        default: d.vtype.vlmul = pip_isa_pkg::LMUL_8;
      endcase
      lm = d.vtype.vlmul[2] ? int'(d.vtype.vlmul) - 8 : int'(d.vtype.vlmul);
      // SEW among the widths the operation allows, with SEW <= LMUL x ELEN for fractional LMUL
      lo = is_fp(op) ? 2 : 0;
      hi = (op inside {pip_pkg::PERM_WREDSUMU, pip_pkg::PERM_WREDSUM}) ? 2 : 3;
      if (op inside {pip_pkg::PERM_FWREDUSUM, pip_pkg::PERM_FWREDOSUM}) hi = 2;
      if (lm < 0 && hi > 3 + lm) hi = 3 + lm;
      if (hi < lo) continue;
      sew = $urandom_range(lo, hi);
      d.vtype.vsew = 3'(sew);
      d.vtype.vta = 1'($urandom());
      d.vtype.vma = 1'($urandom());
      vlmax = (lm >= 0) ? (VLEN >> (3 + sew)) << lm : (VLEN >> (3 + sew)) >> (-lm);
      epe = (int'(pip_pkg::DLEN) / 8) >> sew;
      d.vl = pick_vl(vlmax, epe);
      d.vstart = '0;
      if (op <= pip_pkg::PERM_RGATHEREI16 || op >= pip_pkg::PERM_MV_XS) begin
        d.vstart = pick_vstart(d.vl, epe);
        if (int'(d.vstart) >= vlmax) d.vstart = pip_pkg::pip_vl_t'(vlmax - 1);
      end
      vm = $urandom_range(2) != 0;
      if (op inside {pip_pkg::PERM_COMPRESS, pip_pkg::PERM_MV_XS, pip_pkg::PERM_FMV_FS}) vm = 1'b1;
      // register groups aligned for the widest operand (vrgatherei16's index at SEW 8 is
      // 2 x LMUL)
      v = (lm > 0) ? lm : 0;
      if (op == pip_pkg::PERM_RGATHEREI16 && lm + 1 - sew > v) v = lm + 1 - sew;
      align = 1 << ((v > 3) ? 3 : v);
      vd = pick_reg(align);
      vs2 = pick_reg(align);
      vs1 = pick_reg(align);
      // legal overlaps of vd and vs2 (slide-downs, reductions)
      if ($urandom_range(9) == 0) vd = vs2;
      form = $urandom_range(2);
      if (op inside {pip_pkg::PERM_SLIDEUP, pip_pkg::PERM_SLIDEDOWN}) begin
        form = $urandom_range(1);
        if (form == 1) vs1 = 5'($urandom());
        else d.opa = pick_offset(int'(d.vl), vlmax);
      end else if (op == pip_pkg::PERM_RGATHER) begin
        if (form == 1) d.opa = pick_offset(int'(d.vl), vlmax);
        if (form == 2) vs1 = 5'($urandom_range(($urandom_range(1) == 0) ? 31 : 3));
      end else begin
        d.opa = {$urandom(), $urandom()};
        if (sew == 2 && $urandom_range(1) == 0) d.opa[63:32] = '1;
        if ($urandom_range(5) == 0) d.opa = 64'($signed(32'($urandom_range(9)) - 5));
      end
      d.insn = encode(op, vm, vd, vs2, vs1, form);
      d.frm = 3'($urandom_range(4));
      d.vxrm = 2'($urandom());
      d.pc = 64'h8000_0000;
      d.priv = 2'd3;
      dec = pip_model_dpi_pkg::pip_model_decode_disp(h, d);
      if (dec.legal && dec.unit == pip_pkg::UNIT_PERM && dec.op == 7'(op)) return;
    end
  endfunction

  // One FP value of width 32 (sew 2) or 64 (sew 3): mostly normal numbers of nearby
  // magnitudes (sums round and cancel), and zeros, infinities, quiet and signalling NaNs,
  // subnormals, the largest finite values and random bit patterns.
  function logic [63:0] fp_value(int sew);
    int eb = (sew == 3) ? 11 : 8;
    int mb = (sew == 3) ? 52 : 23;
    int bias = (1 << (eb - 1)) - 1;
    logic [63:0] s = 64'($urandom_range(1));
    logic [63:0] m = {$urandom(), $urandom()} & ((64'd1 << mb) - 1);
    logic [63:0] e;
    case ($urandom_range(
        19
    ))
      0: e = 0;
      1: begin
        e = 0;
        m = 0;
      end
      2: begin
        e = (64'd1 << eb) - 1;
        m = 0;
      end
      3: begin
        e = (64'd1 << eb) - 1;
        m = m | (64'd1 << (mb - 1));
      end
      4: begin
        e = (64'd1 << eb) - 1;
        m = (m & ~(64'd1 << (mb - 1))) | 64'd1;
      end
      5: e = (64'd1 << eb) - 2;
      6: return {$urandom(), $urandom()};
      default: begin
        int x;
        x = bias + int'($urandom_range(16)) - 8;
        e = 64'(x);
      end
    endcase
    return (s << (eb + mb)) | (e << mb) | m;
  endfunction

  // One lane word of an other-unit load. flavor: 0 random, 1 index values at SEW sew for an
  // operand of vlmax elements, 2 FP values, 3 sparse mask bits, 4 zeros, 5 ones.
  function logic [63:0] shaped_word(int flavor, int sew, int vlmax);
    logic [63:0] w;
    int ew;
    ew = 8 << sew;
    w  = {$urandom(), $urandom()};
    case (flavor)
      1: begin
        for (int e = 0; e < 64 / ew; e++) begin
          logic [63:0] x;
          case ($urandom_range(
              9
          ))
            0: x = 64'($urandom_range(vlmax, 2 * vlmax));
            1: x = '1;
            2: x = {$urandom(), $urandom()};
            default: x = 64'($urandom_range((vlmax > 0) ? vlmax - 1 : 0));
          endcase
          for (int b = 0; b < ew; b++) w[e*ew+b] = x[b];
        end
      end
      2: begin
        for (int e = 0; e < 64 / ew; e++) begin
          logic [63:0] x;
          x = fp_value(sew);
          for (int b = 0; b < ew; b++) w[e*ew+b] = x[b];
        end
      end
      3: begin
        w = '0;
        for (int b = 0; b < 64; b++) if ($urandom_range(23) == 0) w[b] = 1'b1;
      end
      4: w = '0;
      5: w = '1;
      default: ;
    endcase
    return w;
  endfunction
endclass
