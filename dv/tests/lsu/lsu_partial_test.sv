// lsu_partial_test: directed precise traps (requirements, respin corner case "a fault at
// element k after earlier elements have been written"). Every odd page of the data region has
// a page fault for loads and stores; each instruction starts a few bytes before such a page, so
// it traps at an element k > vstart that is not the first of an EG: vlm.v, vle8.v, vse8.v,
// vsm.v and vle32.v in turn, at vstart 0 or 1. The host commits each as partial (elements
// [vstart, k) only; nothing at or past k may change, tail included, so the EG holding k keeps
// its old bytes from k on), repairs the page and restarts the instruction at vstart = k.
class lsu_partial_test extends lsu_dir_test;
  function new(virtual lsu_if v, virtual tb_clk_if c, virtual tb_axi_if a, virtual tb_xlate_if x);
    super.new(v, c, a, x);
  endfunction

  virtual function void scenario(string name);
    cfg.data_pages  = 16;
    cfg.fault_pages = 0;
  endfunction

  virtual function host_seq make_program();
    host_seq s = new();
    longint unsigned base_vpn = cfg.data_base >> 12;
    int unsigned vb = VB;  // bytes of one register
    load_regs(s);
    for (int unsigned i = 0; i < 7; i++) begin
      longint unsigned vpn = base_vpn + 2 * longint'(i) + 1;
      int unsigned off = 5 + 2 * (i % 4);
      longint unsigned a = (vpn << 12) - longint'(off);
      int unsigned vs = i % 2;
      env.fixed_faults.push_back(vpn);
      case (i % 5)
        0:
        void'(s.add_vec(
            "vlm",
            host_isa::mem(
                0, 0, 1, pip_isa_pkg::UMOP_MASK, 10, pip_isa_pkg::MW_E8, 8
            ),
            a,
            3'd0,
            pip_isa_pkg::LMUL_8,
            pip_cfg_pkg::VLEN,
            vs,
            0,
            0
        ));
        1:
        void'(s.add_vec(
            "vle8",
            host_isa::mem(
                0, 0, 1, pip_isa_pkg::UMOP_UNIT, 10, pip_isa_pkg::MW_E8, 16
            ),
            a,
            3'd0,
            pip_isa_pkg::LMUL_1,
            vb,
            vs,
            1,
            1
        ));
        2:
        void'(s.add_vec(
            "vse8",
            host_isa::mem(
                1, 0, 1, pip_isa_pkg::UMOP_UNIT, 10, pip_isa_pkg::MW_E8, 16
            ),
            a,
            3'd0,
            pip_isa_pkg::LMUL_1,
            vb,
            vs
        ));
        3:
        void'(s.add_vec(
            "vsm",
            host_isa::mem(
                1, 0, 1, pip_isa_pkg::UMOP_MASK, 10, pip_isa_pkg::MW_E8, 8
            ),
            a,
            3'd0,
            pip_isa_pkg::LMUL_8,
            pip_cfg_pkg::VLEN,
            vs
        ));
        default:
        void'(s.add_vec(
            "vle32",
            host_isa::mem(
                0, 0, 1, pip_isa_pkg::UMOP_UNIT, 10, pip_isa_pkg::MW_E32, 24
            ),
            a - 3,
            3'd2,
            pip_isa_pkg::LMUL_1,
            vb / 4,
            vs,
            0,
            1
        ));
      endcase
    end
    return s;
  endfunction

  virtual function void report();
    if (env.ctx.n_partial_k < 5) begin
      tb_log::error($sformatf("only %0d traps at k > vstart", env.ctx.n_partial_k));
    end
  endfunction
endclass : lsu_partial_test
