// lsu_stride_test: directed strided loads and stores (+test=sdirect), at EEW 8, 16, 32 and 64,
// through every check of the bench (resolutions, element transfers, W beats, VRF writes and
// the memory image against the reference model). Per EEW: stride 0 (every element reads the
// same address; stores write it in element order, the last element wins), stride EEW masked
// with vstart, stride -EEW masked, strides of a page and more (one page per element, upwards
// and downwards), a small multiple with vstart in the middle, a stride that is not a multiple
// of EEW (misaligned element 1: precise trap), the same for a store with vstart 2, vl = 0, a
// masked load whose misaligned elements are all inactive, a load and a store that run into a
// faulting page at element 5 (partial, repaired, restarted), a masked load whose only element
// on a faulting page is inactive (no trap), masked and unmasked loads and a store on a device
// page (element order after commit), stride 0 on the device page (one read per element), and
// a load and a store over SLVERR/DECERR beats. Masks come from planted bytes loaded into v0
// with vlm.v. +test=strap0, skill, kback and kstale run the short programs of make_trap0,
// make_kill, make_back and make_stale instead.
// Data region pages: 0 register contents, 1 mask patterns, 2..8 plain, 9 device, 10 plain,
// 11 error beats, 12..13 plain, 14 persistent fault, 15 plain, 16..31 faulting pages that the
// host repairs after their trap.
class lsu_stride_test extends lsu_dir_test;
  localparam int unsigned P_DEV = 9;
  localparam int unsigned P_ERR = 11;
  localparam int unsigned P_NOFIX = 14;

  function new(virtual lsu_if v, virtual tb_clk_if c, virtual tb_axi_if a, virtual tb_xlate_if x);
    super.new(v, c, a, x);
  endfunction

  virtual function void scenario(string name);
    dir_defaults(32, 5);
    if (name == "kback") begin
      // The host holds each load uncommitted until its data is back, flushes it and
      // dispatches it again; the second instance is committed at once and issued while its
      // own reads are still out (memory latency 150 to 200 cycles).
      cfg.flush_back_pct = 100;
      cfg.cdly_min = 0;
      cfg.cdly_max = 2;
      cfg.lat_min = 150;
      cfg.lat_max = 200;
      cfg.p_filler = 0;
    end
    if (name == "kstale") begin
      cfg.cdly_min = 0;
      cfg.cdly_max = 2;
      cfg.lat_min = 60;
      cfg.lat_max = 80;
      cfg.w_ready_pct = 5;  // the store's 16 W beats take about 300 cycles
      cfg.p_filler = 0;
    end
    if (name == "skill") begin
      // Every strided load is aimed at while its first element read is certainly in flight
      // (no read returns before lat_min), not left to a per-cycle draw that its read window
      // may escape.
      cfg.flush_rd_aim = 1;
      cfg.cdly_min = 60;
      cfg.cdly_max = 80;
    end
  endfunction

  // +test=skill: strided loads, each flushed once while its element reads are returning and
  // dispatched again (the requirements' corner case "a flush while that instruction's loads
  // are still returning"), then a unit-stride load after them.
  function host_seq make_kill();
    host_seq s = new();
    logic [31:0] ff = host_isa::mem(0, 0, 1, pip_isa_pkg::UMOP_FOF, 10, pip_isa_pkg::MW_E8, 24);
    logic [31:0] ue = host_isa::mem(0, 0, 1, pip_isa_pkg::UMOP_UNIT, 10, pip_isa_pkg::MW_E32, 24);
    longint unsigned a_ff = pg(7) + 'hc4f;
    longint unsigned a_ue = pg(5);
    for (int unsigned k = 0; k < 2; k++) begin
      // each strided load is followed by a unit-stride load whose burst is also in flight
      sx(s, 0, 2, 1, 8, pg(6) + 'hb26, -294, 7, 5);
      void'(s.add_vec("vle8ff", ff, a_ff, 3'd0, pip_isa_pkg::LMUL_4, 64));
      sx(s, 0, 4, 1, 16, pg(2) + 'h40, 4096 + 4, 4);
      void'(s.add_vec("vle32", ue, a_ue, 3'd2, pip_isa_pkg::LMUL_1, pip_cfg_pkg::VLEN / 32));
      sx(s, 0, 1, 1, 8, pg(3) + 'h11, 0, 16);
      sx(s, 0, 8, 1, 16, pg(4) + 'h80, 8, 8);
    end
    return s;
  endfunction

  // +test=strap0: traps at element k = vstart of strided accesses whose later elements lie on
  // ok pages (a load reads them ahead of the resolution and drains them): element 0 on a
  // faulting page (vlse32, vlse8, vsse32), element 1 = vstart on a faulting page, element 0
  // misaligned; then, for contrast, a trap at k = 1 > vstart. Faulting pages are the even
  // pages from 16 on; the odd pages are plain.
  function host_seq make_trap0();
    host_seq s = new();
    for (int unsigned i = 0; i < 5; i++) env.fixed_faults.push_back(pg(16 + 2 * i) >> 12);
    sx(s, 0, 4, 1, 8, pg(16) + 'h5c, 4096 + 4, 2);  // element 0 faults, element 1 page 17
    sx(s, 0, 4, 1, 16, pg(19) + 'h40, -4096, 4, 1);  // element 1 = vstart faults (page 18)
    sx(s, 1, 4, 1, 24, pg(20) + 'h5c, 4096 + 4, 2);  // store, element 0 faults
    sx(s, 0, 4, 1, 8, pg(3) + 'h102, 2, 4);  // element 0 misaligned, 1 and 3 aligned
    sx(s, 0, 1, 1, 16, pg(22) + 5, 4096 + 1, 2);  // EEW 8, element 0 faults
    sx(s, 0, 4, 1, 24, pg(23) + 'h40, 4096, 2);  // k = 1 > vstart: element 1 faults (page 24)
    return s;
  endfunction

  // +test=kback: a unit-stride load and a strided load, each flushed once after its read data
  // has arrived (before its commit) and dispatched again; the second instance reserves the
  // killed one's read data buffer slots and must wait for its own beats.
  function host_seq make_back();
    host_seq s = new();
    logic [31:0] ue = host_isa::mem(0, 0, 1, pip_isa_pkg::UMOP_UNIT, 10, pip_isa_pkg::MW_E32, 8);
    void'(s.add_vec("vle32", ue, pg(2) + 'h180, 3'd2, pip_isa_pkg::LMUL_1, pip_cfg_pkg::VLEN / 32));
    sx(s, 0, 4, 1, 16, pg(3) + 'h40, 4096 + 4, 4);
    return s;
  endfunction

  // +test=kstale: a store S of 8 registers to page 6 whose W beats are slow; a wrong-path load
  // L (page 2, not ordered behind S) whose data arrives while it is uncommitted, then flushed
  // and never dispatched again; a load M of page 6 that must wait for S's write response
  // before its AR, while it can already be committed and issued. M may only write the VRF
  // with the data of its own read (the read data buffer slots that L left behind are M's
  // after the kill, and their contents are stale).
  function host_seq make_stale();
    host_seq s = new();
    logic [31:0] st = host_isa::mem(1, 7, 1, pip_isa_pkg::UMOP_WHOLE, 10, pip_isa_pkg::MW_E8, 0);
    logic [31:0] l64 = host_isa::mem(0, 0, 1, pip_isa_pkg::UMOP_UNIT, 10, pip_isa_pkg::MW_E64, 8);
    logic [31:0] l32 = host_isa::mem(0, 0, 1, pip_isa_pkg::UMOP_UNIT, 10, pip_isa_pkg::MW_E32, 16);
    int unsigned vl64 = pip_cfg_pkg::VLEN / 64;
    int unsigned vl32 = pip_cfg_pkg::VLEN / 32;
    void'(s.add_vec("vs8r", st, pg(6), 3'd0, pip_isa_pkg::LMUL_1, 0));
    void'(s.add_vec("vle64", l64, pg(2) + 'h200, 3'd3, pip_isa_pkg::LMUL_1, vl64));
    env.host.wrong_path[1] = 1;
    void'(s.add_vec("vle32", l32, pg(6) + 'h40, 3'd2, pip_isa_pkg::LMUL_1, vl32));
    return s;
  endfunction

  virtual function host_seq make_program();
    host_seq s = new();
    if (cfg.test == "strap0") return make_trap0();
    if (cfg.test == "skill") return make_kill();
    if (cfg.test == "kback") return make_back();
    if (cfg.test == "kstale") return make_stale();
    elem_region(s, P_DEV, P_ERR, P_NOFIX);
    for (int unsigned k = 0; k < 4; k++) begin
      int unsigned eew = 1 << k;
      longint e = longint'(eew);
      int unsigned vlmax = 4 * pip_cfg_pkg::VLEN / (8 * eew);
      longint unsigned f;
      // Stride 0
      sx(s, 0, eew, 1, 8, pg(2) + 64 * e, 0, vlmax);
      sx(s, 1, eew, 1, 16, pg(3) + 128 * e, 0, 7);
      sx(s, 0, eew, 1, 24, pg(3) + 128 * e, 0, 3, 1);  // reads what the last element wrote
      // Stride EEW, masked, vstart 3; stride -EEW masked
      set_v0(s, 0);
      sx(s, 0, eew, 0, 8, pg(2) + 512, e, vlmax, 3, 1, 1);
      set_v0(s, 1);
      sx(s, 1, eew, 0, 16, pg(5) - 8 * e, -e, vlmax, 0);
      // Page strides, upwards and downwards
      sx(s, 0, eew, 1, 24, pg(2) + 16 * e, 4096 + e, 6);
      sx(s, 1, eew, 1, 8, pg(8) + 512, -4096, 5);
      sx(s, 0, eew, 1, 16, pg(8) + 520, -(4096 + 2 * e), 5, 1);
      // Small multiple with vstart in the middle, tail agnostic
      sx(s, 0, eew, 1, 24, pg(6) + 8, 3 * e, vlmax, vlmax / 2, 0, 1);
      // vl = 0
      sx(s, 0, eew, 1, 8, pg(4), e, 0);
      sx(s, 1, eew, 1, 8, pg(4), e, 0);
      if (eew > 1) begin
        // Stride not a multiple of EEW: element 1 misaligned (trap, dropped)
        sx(s, 0, eew, 1, 8, pg(7) + 64, e + 1, 9);
        sx(s, 1, eew, 1, 16, pg(7) + 256, e + 1, 9, 2);
        // Masked, even elements active: at EEW 16 every active element is aligned (no
        // trap); at EEW 32 and 64 element 2 is the first active misaligned one
        set_v0(s, 0);
        sx(s, 0, eew, 0, 24, pg(7) + 512, e + 1, 9, 0, 1);
      end
      // Into a faulting page at element 5 (load, then store with vstart 1)
      f = fix_page();
      sx(s, 0, eew, 1, 8, f - 5 * 2 * e, 2 * e, vlmax);
      f = fix_page();
      sx(s, 1, eew, 1, 16, f - 5 * 3 * e, 3 * e, vlmax, 1);
      // Masked: the element on the persistent faulting page is inactive (no trap)
      set_v0(s, 2);
      sx(s, 0, eew, 0, 24, pg(P_NOFIX - 1) + 64 * e, 4096, 3);
      // Device page: masked load, unmasked load with vstart, store, stride 0
      set_v0(s, 1);
      sx(s, 0, eew, 0, 8, pg(P_DEV) + 64, 2 * e, 20, 0, 1);
      sx(s, 0, eew, 1, 16, pg(P_DEV) + 1024, e, 20, 4);
      sx(s, 1, eew, 1, 24, pg(P_DEV) + 2048, -e, 12);
      sx(s, 0, eew, 1, 8, pg(P_DEV) + 2048, 0, 6);
      // SLVERR/DECERR beats
      sx(s, 0, eew, 1, 16, pg(P_ERR) + db - 2 * e, e * 2, int'(3 * db / (2 * e)) + 4);
      sx(s, 1, eew, 1, 24, pg(P_ERR) + 4 * db + e, db, 4);
    end
    dump_regs(s, 10);  // the final image covers the registers
    return s;
  endfunction

  virtual function void report();
    lsu_ctx c = env.ctx;
    if (cfg.test == "strap0") begin
      if (c.n_elem_trap < 6) tb_log::error($sformatf("only %0d strided traps", c.n_elem_trap));
      return;
    end
    if (cfg.test == "kstale") begin
      if (c.n_flush_back != 1) tb_log::error("the wrong-path load was not flushed after its data");
      return;
    end
    if (cfg.test == "kback") begin
      if (c.n_flush_back < 2)
        tb_log::error($sformatf("only %0d flushes after the data", c.n_flush_back));
      return;
    end
    if (cfg.test == "skill") begin
      if (c.n_killed_rd_elem < 6) begin
        tb_log::error($sformatf(
                      "only %0d strided loads killed with reads in flight", c.n_killed_rd_elem));
      end
      return;
    end
    if (c.n_nar == 0 || c.n_naw == 0 || c.n_nar_dev == 0) begin
      tb_log::error($sformatf(
                    "element reads %0d (device %0d), writes %0d: strided accesses %s",
                    c.n_nar,
                    c.n_nar_dev,
                    c.n_naw,
                    "not executed (strided classes not in the decoder's built set?)"
                    ));
    end
    if (c.n_elem_trap < 8 || c.n_partial_k < 4) begin
      tb_log::error($sformatf(
                    "only %0d strided traps (%0d at k > vstart)", c.n_elem_trap, c.n_partial_k));
    end
    if (c.n_buserr < 2) tb_log::error($sformatf("only %0d bus error events", c.n_buserr));
  endfunction
endclass : lsu_stride_test
