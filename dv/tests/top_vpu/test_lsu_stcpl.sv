// test_lsu_stcpl: a store completes only after it has read all its data and issued its writes
// (host interface, "Completion"), here for element stores that follow a masked strided segment
// store without an active segment (LSU specification, "Strided and indexed segments", "Store
// back end"). Two programs, dispatched back to back and committed as soon as resolved, memory
// latencies of 2 to 30 cycles, v0 = 0 at the start of each:
//   A: vssseg8e64.v v3, (a0), 0x40, v0.t (e8 mf8 vl 2); vsse64.v v0, (a1), 16 (e32 m4 vl 3,
//      the dense stride class); vle32.v v8 (e32 m4 vl 8); vle8.v v16 (e8 m1 vl 16); in the
//      second A of a round also vle64.v v20 (e64 m1 vl 2) and vle16.v v12 (e16 m1 vl 8)
//   B: vmandn.mm v24, v24, v8 (e32 m2 vl 1); vssseg7e64.v v24, (a0), 0x38, v0.t (e16 mf4 vl 1);
//      vsse16.v v24, (a2), 0 (stride 0, vl 1); vlseg3e8.v v16 (the same vtype); vle16.v v8
//      (e64 m8 vl 4, the loaded indices multiples of 8); vluxei16.v v16, (a3), v8; vs1r.v v24;
//      vle32.v v0 (e32 m1 vl 2); vle8ff.v v16, v0.t
//   C: per vl 1 and 2 and stride 64 and 0x100, a masked vssseg8e64.v (e64 m1) without an
//      active segment followed at once by vsse64.v at stride 24 (e64 m4 vl 4), and again by
//      vsse64.v at stride 8 (vl 3)
//   where a0, a3 and the index table are one address (+same_base=1, the default: the accesses
//   overlap and wait for each other; 0 gives each its own range)
// in ROUNDS rounds (0 .. 7 unit-stride loads, A, B, A, B, C back to back; each A from the second
// on starts with vmv.v.i v0, 0), RUNS rounds per base offset: every address of a round lies
// OFFS[i] bytes past a 32-byte boundary (0, 8, 16 and 24: every 8-byte offset within a data beat
// of either configuration, so the inactive segments' pieces start at each position within a
// beat and span a varying number of beats).
// Besides the scoreboard's checks, the test's own monitors record every strobed W byte (from
// the AW and W handshakes) and every granted store-data read of the VRF (RQ_LSU_ST, by the
// instruction's scoreboard entry) and check, for every committed store at its completion:
// - every byte of every active body element that the reference model writes was strobed in a
//   W beat between the store's commit and its completion;
// - an unmasked store has been granted the read of every VRF word of its body (every field
//   group's EGs of [vstart, vl); whole-register and mask stores: their registers' words).
// The test prints, per offset, the rounds with any error (their own or the scoreboard's) and
// the stores that completed early.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_lsu_stcpl extends test_lsu_dir;
  localparam int unsigned NOFFS = 4;
  localparam int unsigned RUNS = 2;
  localparam int unsigned ROUNDS = NOFFS * RUNS;
  localparam longint unsigned OFFS[NOFFS] = '{0, 8, 16, 24};
  localparam int unsigned EGS = pip_pkg::EGS_PER_REG;
  localparam int unsigned DB = pip_pkg::DLEN_BYTES;
  localparam longint unsigned STRB = longint'(pip_pkg::AXI_STRB_W);

  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    int unsigned     size;
    int unsigned     beat;
  } aw_t;

  // A committed store: its record, the model's element bytes, its body words (unmasked)
  typedef struct {
    sb_ent           x;
    longint unsigned bytes[$];
    int unsigned     words[$];
    bit              checked;
  } st_t;

  aw_t aws[$];  // AW handshakes whose W beats are not all seen
  int unsigned w_early;  // W beats ahead of their AW
  longint unsigned w_byte[longint unsigned][$];  // byte address -> cycles of its strobes
  // model sequence number of a store -> store-data word -> cycle of its first grant
  longint unsigned rd_gnt[longint unsigned][int unsigned];
  st_t st[$];
  bit seen[longint unsigned];
  bit same_base = 1;
  int unsigned n_st_chk;
  int unsigned n_st_bad;
  int unsigned n_bad_round[NOFFS];  // rounds with any error, per offset
  int unsigned n_st_bad_off[NOFFS];  // stores completed early, per offset

  function new();
    super.new();
    name = "lsu_stcpl";
  endfunction

  // Index table of B (four 16-bit indices, multiples of 8) at t.
  function void plant_index(longint unsigned t);
    for (int unsigned i = 0; i < 4; i++) begin
      logic [15:0] v = 16'(8 * (1 + 3 * i + ($urandom % 64)));
      e.hooks.init8(t + 2 * longint'(i), v[7:0]);
      e.hooks.init8(t + 2 * longint'(i) + 1, v[15:8]);
    end
  endfunction

  // Address of an instruction at offset o of its region b; with same_base the accesses named
  // (a0) in the header all use one address (they overlap and wait for each other as the
  // ordering rules require; the index table then lies there too).
  function longint unsigned ad(longint unsigned b, longint unsigned o);
    return same_base ? b + 'h400 : b + o;
  endfunction

  function void prog_a(host_seq s, longint unsigned b, bit clear_v0, bit more_loads);
    if (clear_v0) void'(op(s, "vmv.v.i", vmv_vi(0, 0), 0, 1, 0, vlenb()));
    void'(mem_op(
        s,
        "vssseg8e64.v",
        elem_insn(
            1, pip_isa_pkg::MOP_STRIDED, 0, 8, 8, 3
        ),
        ad(
            b, 'h100
        ),
        1,
        -3,
        2,
        'h40
    ));
    void'(mem_op(
        s, "vsse64.v", elem_insn(1, pip_isa_pkg::MOP_STRIDED, 1, 1, 8, 0), b + 'h800, 4, 2, 3, 16
    ));
    void'(mem_op(
        s, "vle32.v", unit_insn(0, pip_isa_pkg::UMOP_UNIT, 1, 1, 4, 8), ad(b, 'hC00), 4, 2, 8
    ));
    void'(mem_op(
        s, "vle8.v", unit_insn(0, pip_isa_pkg::UMOP_UNIT, 1, 1, 1, 16), ad(b, 'hE00), 1, 0, 16
    ));
    if (!more_loads) return;
    void'(mem_op(
        s, "vle64.v", unit_insn(0, pip_isa_pkg::UMOP_UNIT, 1, 1, 8, 20), ad(b, 'hF00), 8, 0, 2
    ));
    void'(mem_op(
        s, "vle16.v", unit_insn(0, pip_isa_pkg::UMOP_UNIT, 1, 1, 2, 12), ad(b, 'hF80), 2, 0, 8
    ));
  endfunction

  function void prog_b(host_seq s, longint unsigned b, bit clear_v0);
    if (clear_v0) void'(op(s, "vmv.v.i", vmv_vi(0, 0), 0, 1, 0, vlenb()));
    plant_index(ad(b, 'hD00));
    // vmandn.mm v24, v24, v8
    void'(op(
        s, "vmandn.mm", host_isa::opv(6'b011000, pip_isa_pkg::F3_OPMVV, 1, 24, 8, 24), 0, 4, 1, 1
    ));
    void'(mem_op(
        s,
        "vssseg7e64.v",
        elem_insn(
            1, pip_isa_pkg::MOP_STRIDED, 0, 7, 8, 24
        ),
        ad(
            b, 'h100
        ),
        2,
        -2,
        1,
        'h38
    ));
    void'(mem_op(
        s, "vsse16.v", elem_insn(1, pip_isa_pkg::MOP_STRIDED, 1, 1, 2, 24), b + 'h800, 2, -2, 1, 0
    ));
    void'(mem_op(
        s, "vlseg3e8.v", unit_insn(0, pip_isa_pkg::UMOP_UNIT, 1, 3, 1, 16), ad(b, 'hC00), 2, -2, 1
    ));
    void'(mem_op(
        s, "vle16.v", unit_insn(0, pip_isa_pkg::UMOP_UNIT, 1, 1, 2, 8), ad(b, 'hD00), 8, 3, 4
    ));
    void'(mem_op(
        s,
        "vluxei16.v",
        elem_insn(
            0, pip_isa_pkg::MOP_IDX_UNORD, 1, 1, 2, 16, 8
        ),
        ad(
            b, 'h2000
        ),
        8,
        3,
        4
    ));
    void'(mem_op(
        s,
        "vs1r.v",
        unit_insn(
            1, pip_isa_pkg::UMOP_WHOLE, 1, 1, 1, 24
        ),
        same_base ? b + 'h900 : b + 'h3000,
        1,
        0,
        vlenb()
    ));
    void'(mem_op(
        s, "vle32.v", unit_insn(0, pip_isa_pkg::UMOP_UNIT, 1, 1, 4, 0), ad(b, 'h1400), 4, 0, 2
    ));
    void'(mem_op(
        s, "vle8ff.v", unit_insn(0, pip_isa_pkg::UMOP_FOF, 0, 1, 1, 16), ad(b, 'h1800), 4, 0, 2
    ));
  endfunction

  // C: v0 = 0; per vl of 1 and 2 and stride 64 and 0x100, a masked vssseg8e64.v (e64 m1)
  // without an active segment, followed at once by vsse64.v v8 at stride 24 (vl 4), and the
  // same followed by vsse64.v v12 at stride 8 (vl 3).
  function void prog_c(host_seq s, longint unsigned b);
    longint unsigned strides[2] = '{64, 'h100};
    void'(op(s, "vmv.v.i", vmv_vi(0, 0), 0, 1, 0, vlenb()));
    foreach (strides[i]) begin
      for (int unsigned vl = 1; vl <= 2; vl++) begin
        longint unsigned o = 'h400 * (longint'(2 * i) + longint'(vl) - 1);
        void'(mem_op(
            s,
            "vssseg8e64.v",
            elem_insn(
                1, pip_isa_pkg::MOP_STRIDED, 0, 8, 8, 16
            ),
            b + o,
            8,
            0,
            vl,
            strides[i]
        ));
        void'(mem_op(
            s,
            "vsse64.v",
            elem_insn(
                1, pip_isa_pkg::MOP_STRIDED, 1, 1, 8, 8
            ),
            b + o + 'h200,
            8,
            2,
            4,
            24
        ));
        void'(mem_op(
            s,
            "vssseg8e64.v",
            elem_insn(
                1, pip_isa_pkg::MOP_STRIDED, 0, 8, 8, 16
            ),
            b + o + 'h100,
            8,
            0,
            vl,
            strides[i]
        ));
        void'(mem_op(
            s,
            "vsse64.v",
            elem_insn(
                1, pip_isa_pkg::MOP_STRIDED, 1, 1, 8, 12
            ),
            b + o + 'h300,
            8,
            2,
            3,
            8
        ));
      end
    end
  endfunction

  static function int unsigned vlenb();
    return pip_cfg_pkg::VLEN / 8;
  endfunction

  virtual function string prepare();
    void'($value$plusargs("same_base=%d", same_base));
    e.init_data();
    return "";
  endfunction

  // ---- monitors, once per cycle right after the rising edge (the cycle that ended)
  function void sample_axi(longint unsigned cyc);
    if (e.avif.awvalid && e.avif.awready) begin
      aw_t a;
      a.addr = longint'(e.avif.awaddr);
      a.len  = int'(e.avif.awlen);
      a.size = int'(e.avif.awsize);
      a.beat = 0;
      aws.push_back(a);
    end
    if (e.avif.wvalid && e.avif.wready) begin
      if (aws.size() == 0) begin
        w_early++;
        tb_log::error("lsu_stcpl: a W beat ahead of its AW (not attributed)");
      end else begin
        // INCR: beat k at the aligned start plus k * 2^size; byte lane j of the data bus
        longint unsigned ba = (aws[0].addr & ~((longint'(1) << aws[0].size) - 1)) +
            (longint'(aws[0].beat) << aws[0].size);
        longint unsigned lane0 = ba & ~(STRB - 1);
        for (int unsigned j = 0; j < pip_pkg::AXI_STRB_W; j++) begin
          if (e.avif.wstrb[j]) w_byte[lane0+longint'(j)].push_back(cyc);
        end
        aws[0].beat++;
        if (aws[0].beat > aws[0].len) void'(aws.pop_front());
      end
    end
  endfunction

  function void sample_reads(longint unsigned cyc);
    pip_pkg::pip_vrf_rreq_t q = e.rvif.rreq[pip_pkg::RQ_LSU_ST];
    if (q.valid && e.rvif.rgnt[pip_pkg::RQ_LSU_ST] && e.sb.by_sb.exists(int'(q.sb_id))) begin
      sb_ent x = e.sb.by_sb[int'(q.sb_id)];
      if (!rd_gnt.exists(x.seq) || !rd_gnt[x.seq].exists(int'(q.word))) begin
        rd_gnt[x.seq][int'(q.word)] = cyc;
      end
    end
  endfunction

  // Words of an unmasked store's body (RISC-V "V" Vector Extension 1.0, sections 7.3 to 7.9).
  static function void body_words(pip_pkg::pip_disp_t d, ref int unsigned w[$]);
    logic [1:0] mop = d.insn[27:26];
    logic [4:0] umop = d.insn[24:20];
    int unsigned vd = int'(d.insn[11:7]);
    int unsigned nf = int'(d.insn[31:29]) + 1;
    int unsigned eew;
    int l2;
    int unsigned fgw;
    int unsigned evl = int'(d.vl);
    int unsigned vs = int'(d.vstart);
    case (d.insn[14:12])
      pip_isa_pkg::MW_E8: eew = 1;
      pip_isa_pkg::MW_E16: eew = 2;
      pip_isa_pkg::MW_E32: eew = 4;
      default: eew = 8;
    endcase
    if (mop == pip_isa_pkg::MOP_UNIT && umop == pip_isa_pkg::UMOP_WHOLE) begin
      for (int unsigned k = vd * EGS; k < (vd + nf) * EGS; k++) w.push_back(k);
      return;
    end
    if (mop == pip_isa_pkg::MOP_UNIT && umop == pip_isa_pkg::UMOP_MASK) begin
      evl = (evl + 7) / 8;
      eew = 1;
      nf  = 1;
    end
    // data EEW of an indexed access is SEW
    if (mop == pip_isa_pkg::MOP_IDX_UNORD || mop == pip_isa_pkg::MOP_IDX_ORD) begin
      eew = 1 << int'(d.vtype.vsew);
    end
    l2  = host_isa::lmul_l2(d.vtype.vlmul) + $clog2(eew) - int'(d.vtype.vsew);
    fgw = host_isa::group_regs(l2) * EGS;
    if (vs >= evl) return;
    for (int unsigned f = 0; f < nf; f++) begin
      for (int unsigned j = (vs * eew) / DB; j <= ((evl - 1) * eew) / DB; j++) begin
        w.push_back(vd * EGS + f * fgw + j);
      end
    end
  endfunction

  // Committed stores (the scoreboard's executing list) not yet recorded.
  function void learn_stores();
    foreach (e.sb.ex[i]) begin
      sb_ent x = e.sb.ex[i];
      st_t r;
      int unsigned n;
      int unsigned eb;
      if (!x.is_store || seen.exists(x.seq)) continue;
      seen[x.seq] = 1;
      r.x = x;
      r.checked = 0;
      n = int
          '(pip_model_dpi_pkg::pip_model_res(e.h, x.seq, pip_model_dpi_pkg::RES_NUM_STORE_ELEMS));
      eb = int
          '(pip_model_dpi_pkg::pip_model_res(e.h, x.seq, pip_model_dpi_pkg::RES_STORE_ELEM_BYTES));
      for (int unsigned k = 0; k < n; k++) begin
        longint unsigned pa = pip_model_dpi_pkg::pip_model_res_store_elem(e.h, x.seq, int'(k));
        for (int unsigned b = 0; b < eb; b++) r.bytes.push_back(pa + longint'(b));
      end
      if (x.disp.insn[25] && n != 0) body_words(x.disp, r.words);
      st.push_back(r);
    end
  endfunction

  // A completed store: its writes and data reads before its completion.
  function void check_store(int unsigned i);
    st_t r = st[i];
    sb_ent x = r.x;
    int unsigned n_wr_late = 0;
    int unsigned n_rd_late = 0;
    longint unsigned first_bad = 0;
    st[i].checked = 1;
    n_st_chk++;
    foreach (r.bytes[k]) begin
      bit ok = 0;
      longint unsigned cs[$];
      if (w_byte.exists(r.bytes[k])) cs = w_byte[r.bytes[k]];
      foreach (cs[c]) if (cs[c] >= x.commit_cyc && cs[c] <= x.cpl_cyc) ok = 1;
      if (!ok && n_wr_late++ == 0) first_bad = r.bytes[k];
    end
    foreach (r.words[k]) begin
      if (!rd_gnt.exists(
              x.seq
          ) || !rd_gnt[x.seq].exists(
              r.words[k]
          ) || rd_gnt[x.seq][r.words[k]] > x.cpl_cyc) begin
        n_rd_late++;
      end
    end
    if (n_wr_late != 0 || n_rd_late != 0) begin
      n_st_bad++;
      tb_log::error($sformatf(
                    {
                      "store %s completed in cycle %0d (committed %0d) with %0d of %0d element ",
                      "bytes not yet written (first %h) and %0d of %0d data words not yet read"
                    },
                    x.sprint(),
                    x.cpl_cyc,
                    x.commit_cyc,
                    n_wr_late,
                    r.bytes.size(),
                    first_bad,
                    n_rd_late,
                    r.words.size()
                    ));
    end
  endfunction

  function void check_done();
    foreach (st[i]) if (!st[i].checked && st[i].x.cpl_cyc != 0) check_store(i);
  endfunction

  // Forgets what a reset clears.
  function void forget();
    aws.delete();
    st.delete();
  endfunction

  task automatic monitor();
    forever begin
      @(posedge e.cvif.clk);
      if (!e.cvif.rst_n) begin
        forget();
        continue;
      end
      sample_axi(e.cvif.cycle);
      sample_reads(e.cvif.cycle);
      learn_stores();
      check_done();
    end
  endtask

  virtual task body();
    fork
      monitor();
    join_none
    for (int unsigned r = 0; r < ROUNDS; r++) begin
      bit ok;
      int unsigned oi = r / RUNS;
      int unsigned err0 = tb_log::errors;
      int unsigned bad0 = n_st_bad;
      int unsigned slot = r % 2;
      longint unsigned b = cfg.data_base + 64'h10000 * longint'(slot) + OFFS[oi];
      host_seq s = new();
      lead(s, (r * 3) % 8, b + 'hF000);
      prog_a(s, b, r != 0, 0);
      prog_b(s, b + 'h4000, 0);
      prog_a(s, b + 'h8000, 1, 1);
      prog_b(s, b + 'hC000, 0);
      prog_c(s, b + 'hE000);
      run_case($sformatf("round %0d (offset %0d)", r, OFFS[oi]), s, 40000, ok);
      e.wait_cycles(1);
      check_done();
      n_st_bad_off[oi] += n_st_bad - bad0;
      if (tb_log::errors != err0) n_bad_round[oi]++;
    end
    e.wait_idle();
    check_done();
    foreach (OFFS[i]) begin
      tb_log::info($sformatf(
                   "lsu_stcpl: offset %0d: %0d of %0d rounds with errors, %0d stores early",
                   OFFS[i],
                   n_bad_round[i],
                   RUNS,
                   n_st_bad_off[i]
                   ));
    end
  endtask

  virtual function string check();
    string why = sweep_result("lsu_stcpl");
    tb_log::info($sformatf(
                 "lsu_stcpl: %0d store completions checked, %0d before their writes or reads",
                 n_st_chk,
                 n_st_bad
                 ));
    if (why == "" && n_st_bad != 0) begin
      why = $sformatf("%0d of %0d stores completed before their writes or data reads", n_st_bad,
                      n_st_chk);
    end
    if (why == "" && n_st_chk < 4 * ROUNDS) begin
      why = $sformatf("only %0d store completions checked", n_st_chk);
    end
    return why;
  endfunction
endclass : test_lsu_stcpl
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
