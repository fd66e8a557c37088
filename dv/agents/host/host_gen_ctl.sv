// host_gen_ctl: the control and scalar items of the random program: illegal encodings that
// must resolve as illegal-instruction traps (w_illegal: a reserved funct6, vset*, vill, a
// misaligned group, PERM rule breaks, segment loads of classes not built, vstart >= VLMAX, a
// non-vector instruction), scalar memory accesses between vector instructions (w_scalar) and
// scalar F, D and M instructions for the scalar arithmetic port (w_sreq).
class host_gen_ctl extends host_gen;
  function new(host_rand_ctx c);
    super.new(c);
  endfunction

  function host_item gen_illegal();
    for (int attempt = 0; attempt < 16; attempt++) begin
      host_item it;
      int unsigned k = $urandom % 8;
      case (k)
        0:
        it = ctx.snap_item(
            "rsvd-funct6",
            host_isa::opv(
                6'b000001, pip_isa_pkg::F3_OPIVV, 1, ctx.pick_reg(8), ctx.pick_reg(8), 8
            ),
            0,
            0
        );
        1:
        it = ctx.snap_item(
            "vsetvli",
            {
              1'b0, 11'($urandom), 5'd10, pip_isa_pkg::F3_OPCFG, 5'd11, pip_isa_pkg::OPC_OP_V
            },
            0,
            0
        );
        2: begin
          it = ctx.snap_item("vadd-vill",
                             host_isa::opv(6'b000000, pip_isa_pkg::F3_OPIVV, 1, 8, 16, 24), 0, 0);
          it.disp.vtype = '0;
          it.disp.vtype.vill = 1'b1;
          it.disp.vl = 0;
        end
        3:
        it = ctx.snap_item(
            "vadd-misaligned-group",
            host_isa::opv(
                6'b000000, pip_isa_pkg::F3_OPIVV, 1, 8, 16, 2 * host_rand_ctx::urange(0, 15) + 1
            ),
            0,
            0
        );
        4: begin
          // PERM encodings that break a PERM rule: vd overlapping vs2 of vslideup, a
          // reduction with vstart != 0, a masked vcompress (decoder specification, "PERM")
          int unsigned r = ctx.pick_reg(8);
          case ($urandom % 3)
            0:
            it = ctx.snap_item(
                "vslideup-overlap",
                host_isa::opv(
                    6'b001110, pip_isa_pkg::F3_OPIVX, 1, r, 5, r
                ),
                1,
                0
            );
            1:
            it = ctx.snap_item(
                "vredsum-vstart",
                host_isa::opv(
                    6'b000000, pip_isa_pkg::F3_OPMVV, 1, 8, 16, 24
                ),
                0,
                host_rand_ctx::urange(
                    1, 7)
            );
            default:
            it = ctx.snap_item(
                "vcompress-masked",
                host_isa::opv(
                    6'b010111, pip_isa_pkg::F3_OPMVV, 0, 8, 16, 24
                ),
                0,
                0
            );
          endcase
        end
        5:
        it = ctx.snap_item(
            "segment-load",
            host_isa::mem(
                0, 1, 1, pip_isa_pkg::UMOP_UNIT, 10, pip_isa_pkg::MW_E8, 8
            ),
            cfg.data_base,
            0
        );
        6: begin
          it = ctx.snap_item(
              "vadd-vstart-vlmax",
              host_isa::opv(
                  6'b000000, pip_isa_pkg::F3_OPIVV, 1, 8, 16, 24
              ),
              0,
              0
          );
          if (host_isa::vlmax(ctx.sew, ctx.lmul) >= (1 << pip_pkg::VL_W)) continue;
          it.disp.vstart = pip_pkg::pip_vl_t'(host_isa::vlmax(ctx.sew, ctx.lmul));
        end
        default: it = ctx.snap_item("not-vector", 32'h0000_0013, 0, 0);
      endcase
      if (!ctx.legal(it)) return it;
    end
    return null;
  endfunction

  // A scalar memory access of the host between vector instructions (ordering handshake).
  function void scalar_access();
    void'(ctx.add_scalar(1'($urandom)));
  endfunction

  // A scalar F, D or M instruction for the scalar arithmetic port, drawn by its driver
  // (host_sreq_gen) when the host reaches it.
  function void scalar_arith();
    void'(ctx.add_sreq('0, "", 1));
    ctx.n_sreq++;
  endfunction
endclass : host_gen_ctl
