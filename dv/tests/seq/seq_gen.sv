// seq_gen: random ARITH0 instructions for the sequencer bench. An encoding is drawn from the
// VALU groups of RISC-V "V" Vector Extension 1.0 (OPIVV/OPIVX/OPIVI, OPMVV/OPMVX: integer,
// carry, compare, merge/move, widening, narrowing, extension, fixed point, mask logical, vid,
// vmv.s.x, vmv<nr>r), with a random vtype (SEW 8..64, LMUL 1/8..8, vta, vma), vl and vstart
// biased to the boundaries (0, 1, element-group edges, VLMAX, vstart >= vl), vxrm, mask bit
// and registers aligned to the operand groups. The reference model decodes it; only legal
// instructions of unit ARITH0 are kept (doc/units/dec.rst "Legality").
class seq_gen;
  int h;
  int unsigned n_tries;

  function new(int model);
    h = model;
  endfunction

  function logic [4:0] pick_reg(int unsigned align);
    return 5'(($urandom_range(31) / align) * align);
  endfunction

  function pip_pkg::pip_vl_t pick_vl(int unsigned vlmax, int unsigned epe);
    int unsigned v;
    case ($urandom_range(
        9
    ))
      0: v = 0;
      1: v = 1;
      2, 3: v = vlmax;
      4: v = (vlmax > 1) ? vlmax - 1 : vlmax;
      5, 6: begin
        // an element-group edge, one before or after it
        v = epe * $urandom_range((vlmax + epe - 1) / epe) + $urandom_range(2) - 1;
        if (v > vlmax) v = vlmax;
      end
      default: v = $urandom_range(vlmax);
    endcase
    return pip_pkg::pip_vl_t'(v);
  endfunction

  function pip_pkg::pip_vl_t pick_vstart(pip_pkg::pip_vl_t vl, int unsigned epe);
    int unsigned v;
    case ($urandom_range(
        9
    ))
      0, 1, 2, 3, 4: v = 0;
      5: v = int'(vl);  // vstart = vl: nothing written
      6: v = int'(vl) + $urandom_range(3);
      7: v = epe * $urandom_range(3) + $urandom_range(2) - 1;
      default: v = (vl > 0) ? $urandom_range(int'(vl) - 1) : 0;
    endcase
    if (v > int'(pip_cfg_pkg::VLEN) - 1) v = int'(pip_cfg_pkg::VLEN) - 1;
    return pip_pkg::pip_vl_t'(v);
  endfunction

  // One random candidate encoding.
  function logic [31:0] encoding(output bit is_whole);
    logic [5:0] f6;
    logic [2:0] f3;
    logic [4:0] vs1;
    logic [4:0] vs2;
    logic       vm;
    is_whole = 1'b0;
    vm = $urandom_range(2) != 0;
    vs1 = 5'($urandom());
    vs2 = 5'($urandom());
    case ($urandom_range(
        5
    ))
      0, 1: begin
        // OPI: integer, carry, compare, merge, saturating, shifts, narrowing
        logic [5:0] opi[] = '{
            6'b000000,
            6'b000010,
            6'b000011,
            6'b000100,
            6'b000101,
            6'b000110,
            6'b000111,
            6'b001001,
            6'b001010,
            6'b001011,
            6'b010000,
            6'b010001,
            6'b010010,
            6'b010011,
            6'b010111,
            6'b011000,
            6'b011001,
            6'b011010,
            6'b011011,
            6'b011100,
            6'b011101,
            6'b011110,
            6'b011111,
            6'b100000,
            6'b100001,
            6'b100010,
            6'b100011,
            6'b100101,
            6'b101000,
            6'b101001,
            6'b101010,
            6'b101011,
            6'b101100,
            6'b101101,
            6'b101110,
            6'b101111
        };
        f6 = opi[$urandom_range(opi.size()-1)];
        case ($urandom_range(
            2
        ))
          0: f3 = pip_isa_pkg::F3_OPIVV;
          1: f3 = pip_isa_pkg::F3_OPIVX;
          default: f3 = pip_isa_pkg::F3_OPIVI;
        endcase
      end
      2: begin
        // OPM: averaging, widening and .w forms
        logic [5:0] opm[] = '{
            6'b001000,
            6'b001001,
            6'b001010,
            6'b001011,
            6'b110000,
            6'b110001,
            6'b110010,
            6'b110011,
            6'b110100,
            6'b110101,
            6'b110110,
            6'b110111
        };
        f6 = opm[$urandom_range(opm.size()-1)];
        f3 = ($urandom_range(1) == 0) ? pip_isa_pkg::F3_OPMVV : pip_isa_pkg::F3_OPMVX;
      end
      3: begin
        // mask logical (vm = 1), vzext/vsext, vid.v
        f3 = pip_isa_pkg::F3_OPMVV;
        case ($urandom_range(
            2
        ))
          0: begin
            f6 = 6'(6'b011000 + $urandom_range(7));
            vm = 1'b1;
          end
          1: begin
            logic [4:0] xu[] = '{
                pip_isa_pkg::XU_VZEXT_VF2,
                pip_isa_pkg::XU_VSEXT_VF2,
                pip_isa_pkg::XU_VZEXT_VF4,
                pip_isa_pkg::XU_VSEXT_VF4,
                pip_isa_pkg::XU_VZEXT_VF8,
                pip_isa_pkg::XU_VSEXT_VF8
            };
            f6  = pip_isa_pkg::F6_VXUNARY0;
            vs1 = xu[$urandom_range(xu.size()-1)];
          end
          default: begin
            f6  = pip_isa_pkg::F6_VMUNARY0;
            vs1 = pip_isa_pkg::MU_VID;
            vs2 = '0;
          end
        endcase
      end
      4: begin
        // vmv.s.x, vmv.v.x / vmv.v.v / vmv.v.i (vmerge with vm = 1)
        if ($urandom_range(1) == 0) begin
          f6  = pip_isa_pkg::F6_VRXUNARY0;
          f3  = pip_isa_pkg::F3_OPMVX;
          vs2 = '0;
          vm  = 1'b1;
        end else begin
          f6 = pip_isa_pkg::F6_VMERGE;
          f3 = 3'($urandom_range(2) == 0 ? pip_isa_pkg::F3_OPIVV :
                  ($urandom_range(1) == 0 ? pip_isa_pkg::F3_OPIVX : pip_isa_pkg::F3_OPIVI));
          vs2 = '0;
          vm = 1'b1;
        end
      end
      default: begin
        // vmv<nr>r.v
        logic [4:0] nr[] = '{5'd0, 5'd1, 5'd3, 5'd7};
        f6 = pip_isa_pkg::F6_VSMUL;
        f3 = pip_isa_pkg::F3_OPIVI;
        vs1 = nr[$urandom_range(3)];
        vm = 1'b1;
        is_whole = 1'b1;
      end
    endcase
    return {f6, vm, vs2, vs1, f3, 5'd0, pip_isa_pkg::OPC_OP_V};
  endfunction

  // Throughput stream: vmseq.vv v(1 + n mod 7), v8, v16 at SEW 8, LMUL 2, 4 or 8, vl = VLMAX:
  // no instruction reads a register written by another one.
  function void next_stream(input int unsigned n, output pip_pkg::pip_disp_t d,
                            output pip_pkg::pip_dec_t dec);
    d = '0;
    d.vtype.vsew = pip_isa_pkg::SEW_8;
    d.vtype.vlmul = 3'($urandom_range(1, 3));
    d.vtype.vta = 1'b1;
    d.vl = pip_pkg::pip_vl_t'((int'(pip_cfg_pkg::VLEN) / 8) << d.vtype.vlmul);
    d.insn = {
      pip_isa_pkg::F6_VMSEQ,
      1'b1,
      5'd8,
      5'd16,
      pip_isa_pkg::F3_OPIVV,
      5'(1 + n % 7),
      pip_isa_pkg::OPC_OP_V
    };
    d.priv = 2'd3;
    dec = pip_model_dpi_pkg::pip_model_decode_disp(h, d);
  endfunction

  // A legal ARITH0 instruction: dispatch record and its decode.
  function void next(output pip_pkg::pip_disp_t d, output pip_pkg::pip_dec_t dec);
    forever begin
      logic [31:0] insn;
      bit is_whole;
      int unsigned lmul_l2;
      int signed lm;
      int unsigned vlmax;
      int unsigned align;
      int unsigned epe;
      n_tries++;
      insn = encoding(is_whole);
      d = '0;
      d.vtype.vsew = 3'($urandom_range(3));
      case ($urandom_range(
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
      d.vtype.vta = 1'($urandom());
      d.vtype.vma = 1'($urandom());
      lm = (d.vtype.vlmul[2]) ? int'(d.vtype.vlmul) - 8 : int'(d.vtype.vlmul);
      vlmax = (lm >= 0) ? (int'(pip_cfg_pkg::VLEN) >> (3 + d.vtype.vsew)) << lm :
          (int'(pip_cfg_pkg::VLEN) >> (3 + d.vtype.vsew)) >> (-lm);
      lmul_l2 = (lm > 0) ? lm : 0;
      // register alignment of the widest operand group (2*LMUL for widening/narrowing)
      align = 1 << ((lmul_l2 < 3) ? lmul_l2 + $urandom_range(1) : 3);
      if (is_whole) align = int'(insn[19:15]) + 1;
      insn[11:7] = pick_reg(align);
      if (insn[24:20] != 0 || $urandom_range(1) == 0) insn[24:20] = pick_reg(align);
      if (insn[14:12] == pip_isa_pkg::F3_OPIVV || insn[14:12] == pip_isa_pkg::F3_OPMVV) begin
        if (!(insn[31:26] inside {pip_isa_pkg::F6_VXUNARY0, pip_isa_pkg::F6_VMUNARY0}))
          insn[19:15] = pick_reg(align);
      end
      epe = (int'(pip_pkg::DLEN) / 8) >> d.vtype.vsew;
      d.insn = insn;
      d.vl = pick_vl(vlmax, epe);
      d.vstart = pick_vstart(d.vl, epe);
      d.vxrm = 2'($urandom());
      d.opa = {$urandom(), $urandom()};
      if ($urandom_range(3) == 0) d.opa = 64'($signed(32'($urandom_range(9)) - 5));
      d.priv = 2'd3;
      dec = pip_model_dpi_pkg::pip_model_decode_disp(h, d);
      if (dec.legal && dec.unit == pip_pkg::UNIT_ARITH0) return;
    end
  endfunction
endclass
