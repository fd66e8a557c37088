// lsu_fof_test: directed fault-only-first loads (+test=fofdirect; RISC-V "V" Vector Extension
// 1.0, section 7.7), at EEW 8, 16, 32 and 64 (SEW = EEW, LMUL = 4), through every check of the
// bench. Per EEW: a load that runs into a faulting page at element 2 (RESOL_TRIM, vl = 2), the
// same with vstart = 2 (trimmed to vstart: nothing written), masked with element 2 inactive
// (trimmed at the first active faulting element, 3), masked with every element on the faulting
// page inactive (OK, no trim), a trim whose first elements lie on a device page (read after
// commit), a trim at element 5 with tail agnostic, a trim one EG and three elements in, faults
// at element 0 unmasked and masked (RESOL_TRAP like vle<eew>.v; the host repairs the page and
// restarts), a misaligned base at vstart 0 (trap) and at vstart 1 (trim to 1), a load over a
// SLVERR beat (no trim: it completes with the bus error) and vl = 0. The host holds dispatch
// behind half of the unresolved loads and flushes and re-dispatches the younger entries after
// the others' trims. Masks come from planted bytes loaded into v0 with vlm.v.
// Data region pages: 0 register contents, 1 mask patterns, 2..9 plain, 10 error beats,
// 11 device, 12 persistent fault, 13 plain, 14 persistent fault, 15 plain, 16..31 faulting
// pages that the host repairs after their trap.
class lsu_fof_test extends lsu_dir_test;
  localparam int unsigned P_ERR = 10;
  localparam int unsigned P_DEV = 11;
  localparam int unsigned P_F1 = 12;
  localparam int unsigned P_F2 = 14;

  function new(virtual lsu_if v, virtual tb_clk_if c, virtual tb_axi_if a, virtual tb_xlate_if x);
    super.new(v, c, a, x);
  endfunction

  virtual function void scenario(string name);
    dir_defaults(32, 10);
    cfg.fof_stall_pct = 50;
  endfunction

  // vle<eew>ff.v at SEW = EEW, LMUL = 4 (vl at most VLMAX).
  function void ff(host_seq s, int unsigned eew, bit vm, int unsigned vd, longint unsigned base,
                   int unsigned vl, int unsigned vstart = 0, bit vma = 0, bit vta = 0);
    int unsigned vlmax = 4 * pip_cfg_pkg::VLEN / (8 * eew);
    if (vl > vlmax) vl = vlmax;
    void'(add_e(
        s,
        $sformatf(
            "vle%0dff", 8 * eew
        ),
        host_isa::mem(
            0, 0, vm, pip_isa_pkg::UMOP_FOF, 10, host_isa::mem_width(eew), vd
        ),
        base,
        eew,
        pip_isa_pkg::LMUL_4,
        vl,
        vstart,
        vma,
        vta
    ));
  endfunction

  virtual function host_seq make_program();
    host_seq s = new();
    fault_page(P_F1);
    fault_page(P_F2);
    device_page(P_DEV);
    err_beat(P_ERR, 2, 2'b10);
    plant_mask(0, 8'hFB);  // element 2 of every 8 inactive
    plant_mask(1, 8'h03);  // elements 0 and 1 of every 8 active
    load_regs(s);
    for (int unsigned k = 0; k < 4; k++) begin
      int unsigned eew = 1 << k;
      longint e = longint'(eew);
      int unsigned vlmax = 4 * pip_cfg_pkg::VLEN / (8 * eew);
      ff(s, eew, 1, 8, pg(P_F2) - 2 * e, vlmax);  // trim to 2
      ff(s, eew, 1, 16, pg(P_F2) - 2 * e, vlmax, 2);  // trim to vstart: nothing written
      set_v0(s, 0);
      ff(s, eew, 0, 24, pg(P_F2) - 2 * e, vlmax, 0, 1);  // element 2 inactive: trim to 3
      set_v0(s, 1);
      ff(s, eew, 0, 8, pg(P_F2) - 2 * e, 8, 0, 0, 1);  // nothing active on the page: OK
      ff(s, eew, 1, 16, pg(P_F1) - 2 * e, vlmax, 1);  // device page, then trim to 2
      ff(s, eew, 1, 24, pg(P_F2) - 5 * e, vlmax, 0, 0, 1);  // trim to 5, tail agnostic
      ff(s, eew, 1, 8, pg(P_F2) - db - 3 * e, vlmax);  // trim one EG and 3 elements in
      ff(s, eew, 1, 16, fix_page(), vlmax);  // element 0: trap, repair, restart
      set_v0(s, 0);
      ff(s, eew, 0, 24, fix_page() + 8 * e, vlmax, 0, 1);  // masked, element 0: trap
      if (eew > 1) begin
        ff(s, eew, 1, 8, pg(3) + 1, vlmax);  // misaligned at element 0: trap
        ff(s, eew, 1, 16, pg(3) + 1, vlmax, 1);  // misaligned from vstart 1: trim to 1
      end
      ff(s, eew, 1, 24, pg(P_ERR) + 2 * db - 3 * e, vlmax);  // SLVERR beat: no trim
      ff(s, eew, 1, 8, pg(4), 0);  // vl = 0
    end
    dump_regs(s, 9);
    return s;
  endfunction

  virtual function void report();
    lsu_ctx c = env.ctx;
    if (c.n_trim < 20 || c.n_fof_trap < 8) begin
      tb_log::error($sformatf(
                    "only %0d trims and %0d traps of vleff (%s",
                    c.n_trim,
                    c.n_fof_trap,
                    "fault-only-first class not in the decoder's built set?)"
                    ));
    end
    if (c.n_trim_flush == 0) tb_log::error("no trim flushed younger entries");
    if (c.n_buserr < 4) tb_log::error($sformatf("only %0d bus error events", c.n_buserr));
  endfunction
endclass : lsu_fof_test
