// test_directed: vle/vadd/vse end to end. For every SEW at LMUL 1 and 4 (and a fractional
// LMUL): two unit-stride loads, vadd.vv, vadd.vx, vadd.vi (masked by a loaded v0 at LMUL 1)
// and unit-stride stores of the three sums. Besides the scoreboard, the stored sums are
// checked against an independent computation from the input bytes.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_directed extends test_base;
  typedef struct {
    longint unsigned a;    // input A
    longint unsigned b;    // input B
    longint unsigned c;    // output: vadd.vv
    longint unsigned d;    // output: vadd.vx
    longint unsigned f;    // output: vadd.vi
    int unsigned     sew;  // bytes
    int unsigned     vl;
    logic [63:0]     x;
    int              imm;
  } case_t;

  case_t cases[$];

  function new();
    super.new();
    name = "directed";
  endfunction

  virtual function void configure();
    cfg.lat_min = 40;
    cfg.lat_max = 60;
    cfg.data_pages = 32;
  endfunction

  local function logic [31:0] ld(int unsigned eew, int vd, bit vm = 1);
    return host_isa::mem(0, 0, vm, pip_isa_pkg::UMOP_UNIT, 10, host_isa::mem_width(eew), vd);
  endfunction

  local function logic [31:0] st(int unsigned eew, int vs3);
    return host_isa::mem(1, 0, 1, pip_isa_pkg::UMOP_UNIT, 10, host_isa::mem_width(eew), vs3);
  endfunction

  virtual function string prepare();
    host_seq s = new();
    longint unsigned base = cfg.data_base;
    logic [2:0] lmuls[3] = '{pip_isa_pkg::LMUL_1, pip_isa_pkg::LMUL_4, pip_isa_pkg::LMUL_F2};
    e.init_data();
    foreach (lmuls[li]) begin
      for (int unsigned sw = 0; sw < 4; sw++) begin
        case_t c;
        int unsigned eew = 1 << sw;
        logic [2:0] lm = lmuls[li];
        if (!host_isa::vtype_ok(3'(sw), lm)) continue;
        c.sew = eew;
        c.vl  = host_isa::vlmax(3'(sw), lm) - (li == 2 ? 1 : 0);
        c.a   = base;
        c.b   = base + 2048;
        c.c   = base + 4096;
        c.d   = base + 6144;
        c.f   = base + 8192;
        c.x   = {$urandom, $urandom};
        c.imm = int'($urandom % 32) - 16;
        base += 10240;
        cases.push_back(c);
        void'(s.add_vec("vle", ld(eew, 4), c.a, 3'(sw), lm, c.vl));
        void'(s.add_vec("vle", ld(eew, 8), c.b, 3'(sw), lm, c.vl));
        void'(s.add_vec(
            "vadd.vv",
            host_isa::opv(
                6'b000000, pip_isa_pkg::F3_OPIVV, 1, 4, 8, 12
            ),
            0,
            3'(sw),
            lm,
            c.vl
        ));
        void'(s.add_vec(
            "vadd.vx",
            host_isa::opv(
                6'b000000, pip_isa_pkg::F3_OPIVX, 1, 4, 5, 16
            ),
            c.x,
            3'(sw),
            lm,
            c.vl
        ));
        void'(s.add_vec(
            "vadd.vi",
            host_isa::opv(
                6'b000000, pip_isa_pkg::F3_OPIVI, 1, 8, c.imm & 31, 20
            ),
            0,
            3'(sw),
            lm,
            c.vl
        ));
        void'(s.add_vec("vse", st(eew, 12), c.c, 3'(sw), lm, c.vl));
        void'(s.add_vec("vse", st(eew, 16), c.d, 3'(sw), lm, c.vl));
        void'(s.add_vec("vse", st(eew, 20), c.f, 3'(sw), lm, c.vl));
      end
    end
    // Masked vadd under a loaded v0, mask undisturbed, then stored (scoreboard only)
    void'(s.add_vec(
        "vlm",
        host_isa::mem(
            0, 0, 1, pip_isa_pkg::UMOP_MASK, 10, pip_isa_pkg::MW_E8, 0
        ),
        cfg.data_base + 60000,
        pip_isa_pkg::SEW_32,
        pip_isa_pkg::LMUL_1,
        host_isa::vlmax(
            2, 0)
    ));
    void'(s.add_vec(
        "vadd.vv.m",
        host_isa::opv(
            6'b000000, pip_isa_pkg::F3_OPIVV, 0, 4, 8, 12
        ),
        0,
        pip_isa_pkg::SEW_32,
        pip_isa_pkg::LMUL_1,
        host_isa::vlmax(
            2, 0
        ) - 3,
        0,
        0,
        1
    ));
    void'(s.add_vec(
        "vse",
        st(
            4, 12
        ),
        cfg.data_base + 61000,
        pip_isa_pkg::SEW_32,
        pip_isa_pkg::LMUL_1,
        host_isa::vlmax(
            2, 0)
    ));
    e.host.load(s);
    return "";
  endfunction

  local function longint unsigned elem(longint unsigned addr, int unsigned i, int unsigned n);
    longint unsigned v = 0;
    for (int unsigned j = 0; j < n; j++) begin
      v |= longint'(e.mem.read8(addr + longint'(i * n) + longint'(j))) << (8 * j);
    end
    return v;
  endfunction

  // Independent check of the sums in the AXI memory.
  virtual function string check();
    foreach (cases[k]) begin
      case_t c = cases[k];
      longint unsigned m = (c.sew == 8) ? '1 : ((64'd1 << (8 * c.sew)) - 1);
      for (int unsigned i = 0; i < c.vl; i++) begin
        longint unsigned a = elem(c.a, i, c.sew);
        longint unsigned b = elem(c.b, i, c.sew);
        longint unsigned imm = longint'(c.imm);
        if (elem(
                c.c, i, c.sew
            ) != ((a + b) & m) || elem(
                c.d, i, c.sew
            ) != ((a + c.x) & m) || elem(
                c.f, i, c.sew
            ) != ((b + imm) & m)) begin
          return $sformatf(
              "SEW %0d vl %0d element %0d: stored %h %h %h, expected %h %h %h",
              8 * c.sew,
              c.vl,
              i,
              elem(
                  c.c, i, c.sew
              ),
              elem(
                  c.d, i, c.sew
              ),
              elem(
                  c.f, i, c.sew
              ),
              (a + b) & m,
              (a + c.x) & m,
              (b + imm) & m
          );
        end
      end
    end
    if (e.host.n_cpl != e.host.n_disp) return "not every instruction completed";
    return "";
  endfunction
endclass : test_directed
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
