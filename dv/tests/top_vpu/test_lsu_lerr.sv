// test_lsu_lerr: the bus-error check of masked strided loads whose element 0 is inactive
// (architecture, "Vector LSU"; LSU specification, "Errors": on SLVERR/DECERR the instruction
// completes, errored read bytes are written as zero and the first errored active element is
// logged; every element of a group beat of a dense load is errored; register map, BUS_LOG,
// BUS_ADDR). Every read of page P answers SLVERR. One case, committed at once, memory latency
// 20:
//   vmv.v.x v0, a0 (e8 m1, vl = VLENB, a0 = the mask byte m: every 8 elements the pattern m)
//   vlse8.v v8, (P + o), s, v0.t (e8 m1 vl 8)
//   vle8.v v16, (Q) (e8 m1 vl 8, Q on another page)
// for every mask m of MASKS (element 0 inactive), stride s of 1, 2, 4, 8, 16, 32 (the dense
// class up to DLEN/8 bytes; 32 is not dense at Sensor-Hub) and 3 (not a power of two), page
// offset o of 64, 65 and 69. The bus-error log is re-armed (ERR_CTRL.BUS_LOG_CLR) before each
// case. Checked per case: the case ends within CASE_BOUND cycles (the load after the errored
// one completes); then BUS_LOG.VALID = 1, WRITE = 0, RESP = 2 (SLVERR) and BUS_ADDR = P + o +
// i * s, the physical address of the first active element i (identity mapping), computed here
// from the specification. The scoreboard checks the registers and the bus-error event against
// the reference model.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_lsu_lerr extends test_lsu_dir;
  localparam int unsigned CASE_BOUND = 3000;
  localparam logic [11:0] A_ERR_CTRL = 12'h018;
  localparam logic [11:0] A_BUS_LOG = 12'h060;
  localparam logic [11:0] A_BUS_ADDR = 12'h068;
  localparam int unsigned NMASK = 8;
  localparam int unsigned NSTRIDE = 7;
  localparam int unsigned NOFS = 3;
  localparam logic [7:0] MASKS[NMASK] = '{8'h02, 8'h04, 8'h0a, 8'h10, 8'h20, 8'h40, 8'h80, 8'haa};
  localparam int unsigned STRIDES[NSTRIDE] = '{1, 2, 4, 8, 16, 32, 3};
  localparam int unsigned OFFSETS[NOFS] = '{64, 65, 69};
  longint unsigned p_err;
  longint unsigned q_ok;
  int unsigned     n_log_bad;

  function new();
    super.new();
    name = "lsu_lerr";
  endfunction

  virtual function void configure();
    super.configure();
    cfg.lat_min = 20;
    cfg.lat_max = 20;
  endfunction

  virtual function string prepare();
    e.init_data();
    p_err = cfg.data_base + 64'h3000;
    q_ok  = cfg.data_base + 64'h5000;
    err_page(p_err, 2'b10);
    return "";
  endfunction

  function host_seq make_case(logic [7:0] m, int unsigned s, int unsigned o);
    host_seq q = new();
    int unsigned vlenb = pip_cfg_pkg::VLEN / 8;
    void'(op(q, "vmv.v.x", vmv_vx(0), longint'(m), 1, 0, vlenb));
    void'(mem_op(
        q,
        "vlse8.v",
        elem_insn(
            0, pip_isa_pkg::MOP_STRIDED, 0, 1, 1, 8
        ),
        p_err + longint'(o),
        1,
        0,
        8,
        longint'(s)
    ));
    void'(mem_op(q, "vle8.v", unit_insn(0, pip_isa_pkg::UMOP_UNIT, 1, 1, 1, 16), q_ok, 1, 0, 8));
    return q;
  endfunction

  // First active element of mask byte m (elements 0 .. 7).
  static function int unsigned first_active(logic [7:0] m);
    for (int unsigned i = 0; i < 8; i++) if (m[i]) return i;
    return 8;
  endfunction

  virtual task body();
    foreach (MASKS[mi]) begin
      foreach (STRIDES[si]) begin
        foreach (OFFSETS[oi]) begin
          logic [7:0] m = MASKS[mi];
          int unsigned s = STRIDES[si];
          int unsigned o = OFFSETS[oi];
          longint unsigned exp_addr = p_err + longint'(o) + longint'(first_active(m) * s);
          string what = $sformatf("mask %h stride %0d offset %0d", m, s, o);
          logic [31:0] lg;
          longint unsigned addr;
          bit ok;
          wr32(A_ERR_CTRL, 32'h4);  // BUS_LOG_CLR: re-arm the log
          run_case(what, make_case(m, s, o), CASE_BOUND, ok);
          if (!ok) continue;
          e.wait_cycles(8);
          rd32(A_BUS_LOG, lg);
          rd64(A_BUS_ADDR, addr);
          if (!lg[31] || lg[4] || lg[1:0] != 2'b10 || addr != exp_addr) begin
            n_log_bad++;
            tb_log::error($sformatf(
                          "%s: BUS_LOG valid %0d write %0d resp %0d BUS_ADDR %h, expected %s %h",
                          what,
                          lg[31],
                          lg[4],
                          lg[1:0],
                          addr,
                          "valid 1 write 0 resp 2 (SLVERR) address",
                          exp_addr
                          ));
          end
        end
      end
    end
    e.wait_idle();
  endtask

  virtual function string check();
    string why = sweep_result("lsu_lerr");
    tb_log::info($sformatf("lsu_lerr: %0d cases with a wrong or missing bus-error log", n_log_bad));
    if (why == "" && n_log_bad != 0) begin
      why = $sformatf("%0d of %0d cases with a wrong or missing bus-error log", n_log_bad, n_case);
    end
    return why;
  endfunction
endclass : test_lsu_lerr
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
