// lsu_dir_test: the scaffolding of the LSU bench's directed programs (lsu_stride_test,
// lsu_fof_test, lsu_idx_test, lsu_seg_test, lsu_partial_test): data-region pages, mask
// patterns planted in memory and loaded into v0 with vlm.v, faulting pages that the host
// repairs after their trap, persistent faults, device pages and SLVERR/DECERR beats, the
// loads of every register from page 0 at the start and the dump of every register at the end
// (so the final memory image covers the register file), and the strided access of SEW = EEW.
// Page 1 holds the mask patterns: pattern k is VLEN/8 bytes of one value at offset 256 * k.
class lsu_dir_test extends lsu_test;
  localparam int unsigned P_MASK = 1;
  localparam int unsigned VB = pip_cfg_pkg::VLEN / 8;  // bytes of one register
  int unsigned next_fix;
  int unsigned fix_first;  // first repaired faulting page
  int unsigned fix_step;  // pages from one repaired faulting page to the next
  longint unsigned db;

  function new(virtual lsu_if v, virtual tb_clk_if c, virtual tb_axi_if a, virtual tb_xlate_if x);
    super.new(v, c, a, x);
    fix_first = 16;
    fix_step = 1;
    db = longint'(pip_pkg::DLEN_BYTES);
  endfunction

  // Knobs of every directed program: a data region of the given pages without random faults,
  // filler (non-memory) instructions, short commit delays.
  function void dir_defaults(int unsigned pages, int unsigned filler_pct);
    cfg.data_pages  = pages;
    cfg.fault_pages = 0;
    cfg.p_filler    = filler_pct;
    cfg.cdly_max    = 10;
  endfunction

  function longint unsigned pg(int unsigned p);
    return cfg.data_base + 4096 * longint'(p);
  endfunction

  // Mask pattern k: VLEN/8 bytes of value b.
  function void plant_mask(int unsigned k, logic [7:0] b);
    for (int unsigned i = 0; i < VB; i++) begin
      env.fixed_byte_pa.push_back(pg(P_MASK) + 256 * longint'(k) + longint'(i));
      env.fixed_byte_val.push_back(b);
    end
  endfunction

  // vlm.v of mask pattern k into v0.
  function void set_v0(host_seq s, int unsigned k);
    void'(s.add_vec(
        "vlm",
        host_isa::mem(
            0, 0, 1, pip_isa_pkg::UMOP_MASK, 10, pip_isa_pkg::MW_E8, 0
        ),
        pg(
            P_MASK
        ) + 256 * longint'(k),
        3'd0,
        pip_isa_pkg::LMUL_8,
        pip_cfg_pkg::VLEN
    ));
  endfunction

  // The next faulting page that the host repairs after its trap; its address.
  function longint unsigned fix_page();
    int unsigned p = fix_first + fix_step * next_fix;
    next_fix++;
    env.fixed_faults.push_back(pg(p) >> 12);
    return pg(p);
  endfunction

  function void fault_page(int unsigned p);
    env.fixed_faults.push_back(pg(p) >> 12);
  endfunction

  function void device_page(int unsigned p);
    env.fixed_device.push_back(pg(p) >> 12);
  endfunction

  // Beat b of page p answered with resp (2'b10 SLVERR, 2'b11 DECERR).
  function void err_beat(int unsigned p, int unsigned b, logic [1:0] resp);
    axi_err_range r = new(pg(p) + longint'(b) * db, pg(p) + (longint'(b) + 1) * db - 1, resp);
    env.fixed_errs.push_back(r);
  endfunction

  // v0 .. v31 loaded from page 0 of the data region (vl8re64.v per 8 registers).
  function void load_regs(host_seq s);
    for (int r = 0; r < 32; r += 8) begin
      void'(s.add_vec(
          "vl8re64",
          host_isa::mem(
              0, 7, 1, pip_isa_pkg::UMOP_WHOLE, 10, pip_isa_pkg::MW_E64, r
          ),
          cfg.data_base + longint'(r) * longint'(VB),
          3'd0,
          pip_isa_pkg::LMUL_1,
          0
      ));
    end
  endfunction

  // The region of the strided and indexed programs: a device page, SLVERR at beat 2 and
  // DECERR at beat 5 of an error page, a persistent fault, mask patterns 0 (even elements
  // active), 1 (odd elements active) and 2 (element 1 of every 8 inactive); the registers
  // loaded.
  function void elem_region(host_seq s, int unsigned dev, int unsigned err, int unsigned nofix);
    fault_page(nofix);
    device_page(dev);
    err_beat(err, 2, 2'b10);
    err_beat(err, 5, 2'b11);
    plant_mask(0, 8'h55);
    plant_mask(1, 8'hAA);
    plant_mask(2, 8'hFD);
    load_regs(s);
  endfunction

  // v0 .. v31 stored to page p on (vs8r.v per 8 registers).
  function void dump_regs(host_seq s, int unsigned p);
    for (int r = 0; r < 32; r += 8) begin
      void'(s.add_vec(
          "vs8r",
          host_isa::mem(
              1, 7, 1, pip_isa_pkg::UMOP_WHOLE, 10, pip_isa_pkg::MW_E8, r
          ),
          pg(
              p
          ) + longint'(r) * longint'(VB),
          3'd0,
          pip_isa_pkg::LMUL_1,
          0
      ));
    end
  endfunction

  // A memory instruction at SEW = EEW (bytes) and the given LMUL encoding.
  function host_item add_e(host_seq s, string name, logic [31:0] insn, longint unsigned base,
                           int unsigned eew, logic [2:0] vlmul, int unsigned vl,
                           int unsigned vstart, bit vma, bit vta);
    return s.add_vec(name, insn, base, 3'($clog2(eew)), vlmul, vl, vstart, vma, vta);
  endfunction

  // A strided access at SEW = EEW, LMUL = 4 (vl at most VLMAX).
  function void sx(host_seq s, bit store, int unsigned eew, bit vm, int unsigned vd,
                   longint unsigned base, longint stride, int unsigned vl, int unsigned vstart = 0,
                   bit vma = 0, bit vta = 0);
    int unsigned vlmax = 4 * pip_cfg_pkg::VLEN / (8 * eew);
    string name = $sformatf("%s%0d", store ? "vsse" : "vlse", 8 * eew);
    host_item it;
    if (vl > vlmax) vl = vlmax;
    it = add_e(
        s,
        name,
        lsu_rand_seq::strided_insn(
            store, vm, eew, vd
        ),
        base,
        eew,
        pip_isa_pkg::LMUL_4,
        vl,
        vstart,
        vma,
        vta
    );
    it.disp.opb = stride;
  endfunction
endclass : lsu_dir_test
