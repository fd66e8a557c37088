// perm_test: pip_perm against the reference model and doc/units/perm.rst. The bench plays
// the scheduler (issue in program order, at most SB_DEPTH instructions executing, other-unit
// loads and stores interleaved in program order), the scoreboard (perm_sb: hazard answers
// from the ranges and progress pointers of doc/units/sched.rst, plus random refusals), the
// VRF (random grants, data VRF_RD_LAT cycles after the grant as seq_vrf_rd returns it, the
// v0 copy) and the writeback (merge per byte, one credit back per token after a
// random delay). The other-unit loads fill the register groups a PERM instruction reads with
// index values, FP special values and sparse masks, and make it wait (RAW); loads and stores
// also make PERM writes wait (WAW, WAR, v0 rules).
// Checked for every instruction: each hazard request against the step list of
// doc/units/perm.rst (perm_plan; kind, read role and word, checked destination word), held
// unchanged until it passes; each VRF read against the same list, granted only after a
// passed check that named it and never before an older writer wrote the word; every token:
// program and word order, whole-word lane enables, the merged word against the model's value
// of that EG after the instruction, no word the model does not write, a passed check for the
// word, no older writer or reader forbidding it, the final token's scalar result (xres) and
// the OR of the flags against the model, one completion token for an empty instruction, at
// most RES_CREDITS tokens waiting for credits, and o_idle.
// Modes: "random"; "reset" (random with a reset in the middle of traffic every 1500 cycles);
// "latency" (one instruction into an idle unit with no refusals, credits back 2 cycles after
// each token: the step, grant and token cycles, reduction result times and vcompress waits of
// perm_lat); "throughput" (streams of gathers, vcpop and slides back to back: one step per
// cycle across instruction boundaries; long slides one at a time with credits back after 2
// and 4 cycles: the credit loop of perm_lat).
// The linter's usage analysis does not follow class members used through object handles, nor
// the fields of a dispatch record or token a check ignores: its unused and undriven warnings
// are waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class perm_test;
  localparam int unsigned NL = pip_cfg_pkg::NLANES;
  localparam int EGS = int'(pip_pkg::EGS_PER_REG);
  localparam int unsigned NW = pip_pkg::VRF_WORDS;
  localparam int unsigned SBD = pip_cfg_pkg::SB_DEPTH;
  localparam int unsigned CRED = pip_pkg::resq_depth(32'(pip_pkg::UNIT_PERM));
  localparam int unsigned RDL = pip_pkg::VRF_RD_LAT;

  virtual perm_if vif;
  bit rnd;  // random traffic (modes random and reset)
  int unsigned n_resets;
  perm_gen gen;
  perm_plan plan;
  perm_sb sb;
  int h;
  string mode;
  int unsigned errors;
  int unsigned cyc;

  pip_pkg::pip_eg_t vrf[NW];
  perm_insn prog[$];  // generated, not issued yet, in program order
  perm_insn offer;
  pip_pkg::pip_sbid_t next_sb;
  int unsigned uid;
  int unsigned n_perm;  // PERM instructions generated

  // Knobs (percent)
  int unsigned p_iss;
  int unsigned p_ok;
  int unsigned p_gnt;
  int unsigned p_ph;
  int unsigned p_other;
  int unsigned p_shape;
  int unsigned cred_min;  // credit return, cycles after the token
  int unsigned cred_max;

  // Port state of the previous cycle
  pip_pkg::pip_hz_req_t prev_hz;
  bit prev_ok;
  pip_pkg::pip_vrf_rreq_t prev_rreq;
  bit prev_rgnt;
  seq_vrf_rd #(1) vrd;  // the VRF read port RQ_PERM
  int unsigned credit_due[$];
  int unsigned n_wbq;  // tokens whose credit has not come back
  int unsigned last_event;  // cycle of the last acceptance, token or other-unit progress

  // Throughput phase
  int phase;
  int unsigned ph_first;
  int unsigned ph_last;
  int unsigned ph_new;
  int unsigned ph_steps;
  int unsigned ph_gaps;

  // Statistics and coverage
  int unsigned n_tokens;
  int unsigned n_words;
  int unsigned n_done;
  int unsigned n_empty;
  int unsigned n_masked;
  int unsigned n_vstart;
  int unsigned n_xres;
  int unsigned n_fflags;
  int unsigned n_other;
  int unsigned n_shape;
  int unsigned n_hz_block;
  int unsigned n_hz_hold;
  int unsigned n_steps_chk;
  int unsigned n_reads;
  int unsigned err_kind[string];
  int unsigned n_dumps;
  int unsigned cov_op_sew[int];
  int unsigned cov_lmul[int];
  int unsigned cov_op_lmul[int];
  int sweep[$];  // (operation x 8 + LMUL log2 + 3) pairs still to be forced (random mode)
  int unsigned cov_pol[int];
  int unsigned cov_off[int];  // slide offsets: 0 zero, 1 below vl, 2 at or above vl, 3 >= 2^32
  int unsigned cov_idx[int];  // scalar gather index: 0 in range, 1 out of range
  perm_lat lat;  // timing checks (modes latency and throughput)

  function new(virtual perm_if inst_vif, string inst_mode);
    vif  = inst_vif;
    mode = inst_mode;
    rnd  = mode == "random" || mode == "reset";
    h    = pip_model_dpi_pkg::pip_model_new_cfg();
    gen  = new(h);
    plan = new();
    sb   = new();
    vrd  = new();
    lat  = new();
  endfunction

  // An error, counted by kind (its first words without numbers); the first few of each kind
  // are printed.
  function void fail(string what);
    string key;
    string word;
    int n;
    errors++;
    key = "";
    word = "";
    n = 0;
    for (int k = 0; k <= what.len() && n < 3; k++) begin
      if (k == what.len() || what[k] == " ") begin
        bit plain;
        plain = word.len() > 0;
        foreach (word[c]) if ((word[c] >= "0" && word[c] <= "9") || word[c] == "#") plain = 0;
        if (plain) begin
          key = (key.len() == 0) ? word : {key, " ", word};
          n++;
        end
        word = "";
      end else begin
        word = {word, what.substr(k, k)};
      end
    end
    err_kind[key]++;
    if (err_kind[key] <= 6) $display("%0t perm cycle %0d: %s", $time, cyc, what);
  endfunction

  function logic [pip_cfg_pkg::VLEN-1:0] v0_copy();
    logic [pip_cfg_pkg::VLEN-1:0] v;
    for (int j = 0; j < EGS; j++) v[j*pip_pkg::DLEN+:pip_pkg::DLEN] = vrf[j];
    return v;
  endfunction

  // Random register state, identical in the bench VRF and the model.
  function void init_state();
    for (int unsigned w = 0; w < NW; w++) begin
      for (int unsigned l = 0; l < NL; l++) begin
        logic [63:0] v;
        v = {$urandom(), $urandom()};
        if ($urandom_range(7) == 0) v = '0;
        if ($urandom_range(7) == 0) v = '1;
        vrf[w][l] = v;
        pip_model_dpi_pkg::pip_model_set_vreg_word(h, int'(w) / EGS, int'(w) % EGS, int'(l), v);
      end
    end
  endfunction

  // ---- program generation

  // A PERM instruction, executed by the model in program order.
  function perm_insn make_perm(pip_pkg::pip_disp_t d, pip_pkg::pip_dec_t dec);
    perm_insn i;
    longint unsigned seq;
    int nw;
    pip_pkg::pip_perm_op_e op;
    i = new();
    i.kind = perm_insn::KIND_PERM;
    i.uid = uid++;
    i.d = d;
    i.dec = dec;
    snapshot(i);
    seq = pip_model_dpi_pkg::pip_model_execute_disp(h, i.d, 1'b1);
    if (seq == pip_model_dpi_pkg::PIP_MODEL_PROBE) fail("model did not commit");
    if (pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_TRAP) != 0) begin
      fail($sformatf("model trapped on %s", i.describe()));
    end
    nw = int'(pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_NUM_WRITES));
    for (int k = 0; k < nw; k++) begin
      int w;
      pip_pkg::pip_eg_t v;
      w = pip_model_dpi_pkg::pip_model_res_write_reg(h, seq, k) * EGS +
          pip_model_dpi_pkg::pip_model_res_write_eg(h, seq, k);
      for (int unsigned l = 0; l < NL; l++) begin
        v[l] = pip_model_dpi_pkg::pip_model_res_write_lane(h, seq, k, int'(l));
      end
      i.exp_word[w] = v;
    end
    i.exp_xres_valid =
        pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_XRES_VALID) != 0;
    i.exp_xres = pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_XRES);
    i.exp_fflags = 5'(pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_FFLAGS));
    i.exp_vxsat = pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_VXSAT) != 0;
    pip_model_dpi_pkg::pip_model_release_before(h, seq);
    i.last_word = -1;
    plan.build(i);
    n_perm++;
    op = pip_pkg::pip_perm_op_e'(dec.op);
    if (plan.empty) n_empty++;
    if (!dec.vm) n_masked++;
    if (d.vstart != 0 && d.vstart < d.vl) n_vstart++;
    if (i.exp_xres_valid) n_xres++;
    if (i.exp_fflags != 0) n_fflags++;
    cov_op_sew[int'(op)*4+int'(d.vtype.vsew)]++;
    cov_lmul[int'(d.vtype.vlmul)]++;
    cov_op_lmul[int'(op)*8+int'(d.vtype.vlmul)]++;
    cov_pol[int'({d.vtype.vta, d.vtype.vma})]++;
    if (op inside {pip_pkg::PERM_SLIDEUP, pip_pkg::PERM_SLIDEDOWN} &&
        dec.src1 == pip_pkg::SRC1_XREG) begin
      if (d.opa == 0) cov_off[0]++;
      else if (d.opa < 64'(d.vl)) cov_off[1]++;
      else if (d.opa < 64'h1_0000_0000) cov_off[2]++;
      else cov_off[3]++;
    end
    if (op == pip_pkg::PERM_RGATHER && dec.src1 == pip_pkg::SRC1_XREG) begin
      cov_idx[(d.opa<64'(plan.vlmax))?0 : 1]++;
    end
    return i;
  endfunction

  // The words of v0, vs1, vs2 and vd (their groups) as the model holds them before i.
  function void snapshot(perm_insn i);
    int regs[4];
    regs = '{0, int'(i.dec.vs1), int'(i.dec.vs2), int'(i.dec.vd)};
    foreach (regs[r]) begin
      for (int g = regs[r]; g < regs[r] + 8 && g < 32; g++) begin
        for (int e = 0; e < EGS; e++) begin
          pip_pkg::pip_eg_t v;
          for (int unsigned l = 0; l < NL; l++) begin
            v[l] = pip_model_dpi_pkg::pip_model_vreg_word(h, g, e, int'(l));
          end
          i.pre[g*EGS+e] = v;
        end
      end
    end
  endfunction

  // The input words of a failing instruction: vs2 and vs1 groups, v0, the old vd word.
  function void dump_inputs(perm_insn i, int w);
    int n;
    n = (i.d.vtype.vlmul[2] || i.d.vtype.vlmul == 0) ? 1 : 1 << i.d.vtype.vlmul;
    $display("  inputs of %s:", i.describe());
    for (int k = 0; k < n * EGS; k++) begin
      $display("    vs2 word %0d: %h", int'(i.dec.vs2) * EGS + k, i.pre[int'(i.dec.vs2)*EGS+k]);
    end
    $display("    vs1 word %0d: %h", int'(i.dec.vs1) * EGS, i.pre[int'(i.dec.vs1)*EGS]);
    for (int k = 0; k < EGS; k++) $display("    v0 word %0d: %h", k, i.pre[k]);
    if (i.pre.exists(w)) $display("    old word %0d: %h", w, i.pre[w]);
  endfunction

  // An other-unit instruction over registers [rg, rg + nregs): a load writes them with
  // shaped values (in the bench VRF when it runs, in the model now), a store reads them.
  function perm_insn make_other(int kind, int rg, int nregs, int flavor, int sew, int vlmax);
    perm_insn i;
    i = new();
    i.kind = kind;
    i.uid = uid++;
    if (rg + nregs > 32) nregs = 32 - rg;
    for (int w = rg * EGS; w < (rg + nregs) * EGS; w++) begin
      i.ph_words.push_back(w);
      if (kind == perm_insn::KIND_LOAD) begin
        pip_pkg::pip_eg_t v;
        for (int unsigned l = 0; l < NL; l++) begin
          v[l] = gen.shaped_word(flavor, sew, vlmax);
          pip_model_dpi_pkg::pip_model_set_vreg_word(h, w / EGS, w % EGS, int'(l), v[l]);
        end
        i.exp_word[w] = v;
      end
    end
    n_other++;
    return i;
  endfunction

  // A load that gives one operand of the next PERM instruction shaped values.
  function void shape_operands(pip_pkg::pip_disp_t d, pip_pkg::pip_dec_t dec);
    pip_pkg::pip_perm_op_e op;
    int sew;
    int lm;
    int vlmax;
    int nregs;
    op = pip_pkg::pip_perm_op_e'(dec.op);
    sew = int'(d.vtype.vsew);
    lm = d.vtype.vlmul[2] ? int'(d.vtype.vlmul) - 8 : int'(d.vtype.vlmul);
    vlmax = (lm >= 0) ? (int'(pip_cfg_pkg::VLEN) >> (3 + sew)) << lm :
        (int'(pip_cfg_pkg::VLEN) >> (3 + sew)) >> (-lm);
    nregs = (lm > 0) ? 1 << lm : 1;
    n_shape++;
    if (!dec.vm && $urandom_range(1) == 0) begin
      prog.push_back(make_other(perm_insn::KIND_LOAD, 0, 1, 3 + $urandom_range(2), 0, 0));
      return;
    end
    case (op)
      pip_pkg::PERM_RGATHER, pip_pkg::PERM_RGATHEREI16: begin
        int iew;
        int em;
        iew = (op == pip_pkg::PERM_RGATHEREI16) ? 1 : sew;
        em  = int'(dec.emul_vs1);
        if (dec.src1 == pip_pkg::SRC1_VREG) begin
          prog.push_back(make_other(
                         perm_insn::KIND_LOAD, int'(dec.vs1), (em > 0) ? 1 << em : 1, 1, iew, vlmax
                         ));
        end else begin
          prog.push_back(make_other(perm_insn::KIND_LOAD, int'(dec.vs2), nregs, 0, sew, vlmax));
        end
      end
      pip_pkg::PERM_FREDUSUM, pip_pkg::PERM_FREDOSUM, pip_pkg::PERM_FREDMIN,
          pip_pkg::PERM_FREDMAX, pip_pkg::PERM_FWREDUSUM, pip_pkg::PERM_FWREDOSUM: begin
        if ($urandom_range(3) == 0) begin
          prog.push_back(make_other(
                         perm_insn::KIND_LOAD, int'(dec.vs1), 1, 2, int'(dec.eew_vs1), vlmax));
        end else begin
          prog.push_back(make_other(perm_insn::KIND_LOAD, int'(dec.vs2), nregs, 2, sew, vlmax));
        end
      end
      pip_pkg::PERM_CPOP, pip_pkg::PERM_FIRST, pip_pkg::PERM_MSBF, pip_pkg::PERM_MSIF,
          pip_pkg::PERM_MSOF, pip_pkg::PERM_IOTA: begin
        prog.push_back(make_other(
                       perm_insn::KIND_LOAD, int'(dec.vs2), 1, 3 + $urandom_range(2), 0, 0));
      end
      pip_pkg::PERM_COMPRESS: begin
        int fl[4] = '{0, 3, 4, 5};
        prog.push_back(make_other(
                       perm_insn::KIND_LOAD, int'(dec.vs1), 1, fl[$urandom_range(3)], 0, 0));
      end
      default: begin
        prog.push_back(make_other(perm_insn::KIND_LOAD, int'(dec.vs2), nregs, 0, sew, vlmax));
      end
    endcase
  endfunction

  // Throughput streams: independent instructions (destinations v8..v15 in rotation, sources
  // in v16..v31, unmasked or masked by a v0 nobody writes).
  function void next_stream(output pip_pkg::pip_disp_t d, output pip_pkg::pip_dec_t dec);
    forever begin
      pip_pkg::pip_perm_op_e op;
      int vlmax;
      logic [4:0] vd;
      logic [4:0] vs2;
      case (phase)
        0: op = pip_pkg::PERM_RGATHER;
        1: op = ($urandom_range(1) == 0) ? pip_pkg::PERM_CPOP : pip_pkg::PERM_FIRST;
        3: op = pip_pkg::PERM_SLIDEDOWN;
        default: begin
          pip_pkg::pip_perm_op_e sl[4] = '{
              pip_pkg::PERM_SLIDEUP,
              pip_pkg::PERM_SLIDEDOWN,
              pip_pkg::PERM_SLIDE1UP,
              pip_pkg::PERM_SLIDE1DOWN
          };
          op = sl[$urandom_range(3)];
        end
      endcase
      d = '0;
      d.vtype.vsew = 3'($urandom_range(3));
      d.vtype.vlmul = pip_isa_pkg::LMUL_1;
      d.vtype.vta = 1'b1;
      d.vtype.vma = 1'($urandom());
      vlmax = int'(pip_cfg_pkg::VLEN) >> (3 + d.vtype.vsew);
      d.vl = pip_pkg::pip_vl_t'(vlmax);
      if (phase == 1) begin
        d.vtype.vsew = 3'(pip_isa_pkg::SEW_8);
        d.vtype.vlmul = pip_isa_pkg::LMUL_8;
        d.vl = pip_pkg::pip_vl_t'($urandom_range(int'(pip_pkg::DLEN) + 1, pip_cfg_pkg::VLEN));
      end
      vd  = 5'(8 + n_perm % 8);
      vs2 = 5'($urandom_range(16, 23));
      if (phase == 3) begin
        // LMUL 8: 8 x EGS_PER_REG destination EGs
        d.vtype.vlmul = pip_isa_pkg::LMUL_8;
        d.vl = pip_pkg::pip_vl_t'(vlmax * 8);
        vd = 5'd8;
        vs2 = 5'd16;
      end
      d.opa = 64'($urandom_range((int'(pip_pkg::DLEN) / 8 >> d.vtype.vsew) - 1));
      d.insn = gen.encode(op, (phase == 1) ? 1'($urandom()) : 1'b1, vd, vs2,
                          5'($urandom_range(24, 31)), 0);
      d.frm = '0;
      d.priv = 2'd3;
      dec = pip_model_dpi_pkg::pip_model_decode_disp(h, d);
      if (dec.legal && dec.unit == pip_pkg::UNIT_PERM && dec.op == 7'(op)) return;
    end
  endfunction

  function void refill();
    pip_pkg::pip_disp_t d;
    pip_pkg::pip_dec_t  dec;
    if (prog.size() != 0) return;
    if (mode == "throughput") begin
      next_stream(d, dec);
      prog.push_back(make_perm(d, dec));
      return;
    end
    if (rnd && $urandom_range(99) < p_other) begin
      int kind;
      int rg;
      int n;
      kind = ($urandom_range(4) < 3) ? perm_insn::KIND_LOAD : perm_insn::KIND_STORE;
      n = 1 << $urandom_range(3);
      rg = ($urandom_range(31) / n) * n;
      prog.push_back(make_other(
                     kind, rg, n, $urandom_range(5), $urandom_range(3), $urandom_range(1, 64)));
      return;
    end
    // Random mode: the first PERM instructions sweep every (operation, LMUL) pair in a random
    // order (sweep, filled by run), so that no seed depends on the draw for any of them.
    if (mode == "random" && sweep.size() != 0) begin
      int pt = sweep.pop_front();
      gen.next_perm(pt / 8, d, dec, pt % 8 - 3);
    end else begin
      gen.next_perm(-1, d, dec);
    end
    if (rnd && $urandom_range(99) < p_shape) shape_operands(d, dec);
    prog.push_back(make_perm(d, dec));
  endfunction

  function perm_insn find(pip_pkg::pip_sbid_t id);
    foreach (sb.list[k]) if (sb.list[k].sb_id == id) return sb.list[k];
    return null;
  endfunction

  function pip_pkg::pip_iss_t iss_of(perm_insn i);
    pip_pkg::pip_iss_t s;
    s         = '0;
    s.sb_id   = i.sb_id;
    s.tag     = pip_pkg::pip_tag_t'(i.uid);
    s.pc      = 64'h8000_0000 + 64'(4 * i.uid);
    s.dec     = i.dec;
    s.opa     = i.d.opa;
    s.opb     = i.d.opb;
    s.vl      = i.dec.evl;
    s.vstart  = i.d.vstart;
    s.vsew    = i.d.vtype.vsew;
    s.vlmul   = i.d.vtype.vlmul;
    s.vta     = i.d.vtype.vta;
    s.vma     = i.d.vtype.vma;
    s.vxrm    = i.d.vxrm;
    s.frm     = i.d.frm;
    s.partial = 1'b0;
    return s;
  endfunction

  // Consecutive steps with equal requests (a PRIME and an SRC that read nothing, for example)
  // show as one request that stays for one cycle per step; the steps after the last one
  // matched that equal it are taken as seen once a different request follows.
  function void skip_equal(perm_insn e);
    while (e.n_chk > 0 && e.n_chk < e.chk_idx.size() &&
           e.steps[e.chk_idx[e.n_chk]].same_request(e.steps[e.chk_idx[e.n_chk-1]])) e.n_chk++;
  endfunction

  // Every older PERM instruction has seen all its hazard checks (which = 0) or reads (1).
  function string older_pending(perm_insn me, int which);
    foreach (sb.list[k]) begin
      perm_insn e;
      e = sb.list[k];
      if (e == me) break;
      if (e.kind != perm_insn::KIND_PERM) continue;
      if (which == 0) skip_equal(e);
      if (which == 0 && e.n_chk < e.chk_idx.size()) return e.describe();
      if (which == 1 && e.n_rd < e.rd_idx.size()) return e.describe();
    end
    return "";
  endfunction

  // ---- scoreboard side: one new hazard request against the step list
  function void check_request(perm_insn me, pip_pkg::pip_hz_req_t q);
    perm_step s;
    logic [2:0] exp_rd;
    string o;
    bit bad;
    o = older_pending(me, 0);
    if (o != "") fail($sformatf("hazard check of %s before the checks of %s", me.describe(), o));
    skip_equal(me);
    me.chk_at[me.n_chk] = cyc;
    n_steps_chk++;
    if (phase >= 0 && mode == "throughput") begin
      if (ph_new == 0) ph_first = cyc;
      else if (cyc != ph_last + 1) ph_gaps++;
      ph_last = cyc;
      ph_new++;
    end
    if (me.n_chk >= me.chk_idx.size()) begin
      if (me.plan_ok) fail($sformatf("more hazard checks than steps in %s", me.describe()));
      me.plan_ok = 1'b0;
      me.n_chk++;
      return;
    end
    s = me.steps[me.chk_idx[me.n_chk]];
    me.n_chk++;
    exp_rd = s.rd ? 3'(1 << s.role) : 3'b000;
    bad = q.rd_valid != exp_rd || q.wr_valid != s.wr;
    if (s.rd && int'(q.rd_word[s.role]) != s.rd_word) bad = 1'b1;
    if (s.wr && int'(q.wr_word) != s.wr_word) bad = 1'b1;
    if (bad && me.plan_ok) begin
      fail($sformatf(
           {
             "hazard check %0d of %s: rd_valid %b words %0d/%0d/%0d wr_valid %0d word %0d,",
             " expected step %s"
           },
           me.n_chk - 1,
           me.describe(),
           q.rd_valid,
           q.rd_word[0],
           q.rd_word[1],
           q.rd_word[2],
           q.wr_valid,
           q.wr_word,
           s.name()
           ));
      me.plan_ok = 1'b0;
    end
  endfunction

  function bit answer_hazard(pip_pkg::pip_hz_req_t q);
    perm_insn me;
    bit ok;
    if (prev_hz.valid && !prev_ok && q != prev_hz) begin
      fail($sformatf("o_hz_req changed before its check passed: %p -> %p", prev_hz, q));
    end
    if (q.valid !== 1'b1) return 1'b1;
    me = find(q.sb_id);
    if (me == null || me.kind != perm_insn::KIND_PERM || !me.accepted || me.done) begin
      fail($sformatf("hazard request of scoreboard entry %0d, which PERM does not execute", q.sb_id
           ));
      return 1'b0;
    end
    if (!(prev_hz.valid && q == prev_hz)) check_request(me, q);
    ok = 1'b0;
    if (sb.blocked_req(me, q)) n_hz_block++;
    else if ($urandom_range(99) >= p_ok) n_hz_hold++;
    else ok = 1'b1;
    if (ok) begin
      if (q.wr_valid) me.passed_wr[int'(q.wr_word)] = 1'b1;
      for (int r = 0; r < 3; r++) begin
        if (q.rd_valid[r]) me.passed_rd[r*4096+int'(q.rd_word[r])] = 1'b1;
      end
    end
    return ok;
  endfunction

  // ---- VRF side: a granted read
  function void check_read(perm_insn me, pip_pkg::pip_vrf_rreq_t r);
    string o;
    int role;
    int w;
    role = int'(r.role);
    w = int'(r.word);
    n_reads++;
    if (role > 2) fail($sformatf("o_rreq role %0d", role));
    o = older_pending(me, 1);
    if (o != "") fail($sformatf("VRF read of %s before the reads of %s", me.describe(), o));
    if (me.n_rd < me.rd_idx.size()) begin
      perm_step s;
      s = me.steps[me.rd_idx[me.n_rd]];
      if ((s.role != role || s.rd_word != w) && me.plan_ok) begin
        fail($sformatf(
             "VRF read %0d of %s: role %0d word %0d, expected step %s",
             me.n_rd,
             me.describe(),
             role,
             w,
             s.name()
             ));
        me.plan_ok = 1'b0;
      end
    end else if (me.plan_ok) begin
      fail($sformatf("more VRF reads than steps read in %s", me.describe()));
      me.plan_ok = 1'b0;
    end
    me.n_rd++;
    if (!me.passed_rd.exists(role * 4096 + w)) begin
      fail($sformatf(
           "VRF read of word %0d role %0d by %s without a passed hazard check",
           w,
           role,
           me.describe()
           ));
    end
    o = sb.check_access(me, w, 1'b0);
    if (o != "") fail($sformatf("VRF read of word %0d by %s: %s", w, me.describe(), o));
  endfunction

  // ---- writeback side: one token
  function void take_token(pip_pkg::pip_res_t r);
    perm_insn i;
    int w;
    string o;
    string msg;
    bit wrote;
    pip_pkg::pip_eg_t v;
    seq_tok::tok_err_e err;
    n_tokens++;
    i = find(r.sb_id);
    if (i == null || i.kind != perm_insn::KIND_PERM || !i.accepted) begin
      fail($sformatf("token of scoreboard entry %0d, which PERM does not execute", r.sb_id));
      return;
    end
    if (i.done) begin
      fail($sformatf("token after the last one of %s", i.describe()));
      return;
    end
    foreach (sb.list[k]) begin
      if (sb.list[k] == i) break;
      if (sb.list[k].kind == perm_insn::KIND_PERM && !sb.list[k].done) begin
        fail($sformatf(
             "token of %s before the last token of %s", i.describe(), sb.list[k].describe()));
        break;
      end
    end
    if (i.n_tokens == 0) i.cyc_res = cyc;
    i.n_tokens++;
    i.tok_cyc.push_back(cyc);
    i.fflags_seen |= r.fflags;
    i.last_xres = r.xres;
    if (r.vxsat) fail($sformatf("token with vxsat of %s", i.describe()));
    w   = int'(r.word);
    err = seq_tok::check(i, r, 1'b1, msg, wrote, v);
    if (err != seq_tok::TOK_OK) fail(msg);
    if (err == seq_tok::TOK_VALUE && n_dumps++ < 6) dump_inputs(i, w);
    if (wrote) begin
      n_words++;
      if (!i.passed_wr.exists(w)) begin
        fail($sformatf("word %0d written by %s without a passed hazard check", w, i.describe()));
      end
      o = sb.check_access(i, w, 1'b1);
      if (o != "") fail($sformatf("word %0d written by %s: %s", w, i.describe(), o));
      o = sb.write_progress(i, w);
      if (o != "") fail($sformatf("%s: %s", i.describe(), o));
      vrf[w] = i.exp_word[w];  // applied at the end of this cycle: the caller reads before it
    end
    if (r.last) begin
      i.done = 1'b1;
      i.last_seen = 1'b1;
      i.cyc_last = cyc;
      n_done++;
      o = seq_tok::check_last(i);
      if (o != "") fail(o);
      if (i.fflags_seen != i.exp_fflags) begin
        fail($sformatf("fflags %b of %s, expected %b", i.fflags_seen, i.describe(), i.exp_fflags));
      end
      if (i.exp_xres_valid && i.last_xres !== i.exp_xres) begin
        fail($sformatf("xres %h of %s, expected %h", i.last_xres, i.describe(), i.exp_xres));
        if (n_dumps++ < 6) dump_inputs(i, -1);
      end
    end
  endfunction

  // ---- other-unit instructions: one word per cycle at most, when the scoreboard allows it
  function void other_progress(ref perm_insn act[$]);
    foreach (sb.list[k]) begin
      perm_insn e;
      bit rv[3];
      int rw[3];
      int w;
      e = sb.list[k];
      if (e.kind == perm_insn::KIND_PERM || e.done || $urandom_range(99) >= p_ph) continue;
      w  = e.ph_words[e.ph_pos];
      rv = '{0, 0, 0};
      rw = '{0, 0, 0};
      if (e.kind == perm_insn::KIND_STORE) begin
        rv[pip_pkg::ROLE_VS3] = 1'b1;
        rw[pip_pkg::ROLE_VS3] = w;
      end
      if (!sb.blocked(e, rv, rw, e.kind == perm_insn::KIND_LOAD, w)) act.push_back(e);
    end
  endfunction

  function void other_apply(perm_insn e);
    int w;
    string o;
    w = e.ph_words[e.ph_pos];
    if (e.kind == perm_insn::KIND_LOAD) begin
      vrf[w] = e.exp_word[w];
      o = sb.write_progress(e, w);
    end else begin
      o = sb.read_progress(e, int'(pip_pkg::ROLE_VS3), w);
    end
    if (o != "") fail(o);
    e.ph_pos++;
    if (e.ph_pos == e.ph_words.size()) e.done = 1'b1;
  endfunction

  function void check_unknown();
    if ($isunknown(vif.res.valid)) fail("o_res.valid unknown");
    if ($isunknown(vif.hz_req.valid)) fail("o_hz_req.valid unknown");
    if ($isunknown(vif.rreq.valid)) fail("o_rreq.valid unknown");
    if ($isunknown(vif.iss_ready)) fail("o_iss_ready unknown");
    if ($isunknown(vif.idle)) fail("o_idle unknown");
  endfunction

  task step();
    pip_pkg::pip_res_t r;
    pip_pkg::pip_hz_req_t q;
    pip_pkg::pip_vrf_rreq_t rq;
    perm_insn act[$];
    bit take;
    bit gnt;
    bit busy;
    bit can_iss;
    int unsigned rp_role;
    int unsigned rp_word;
    perm_insn rp_i;
    @(posedge vif.clk);
    #1;
    cyc++;
    check_unknown();
    r = vif.res;
    take = r.valid === 1'b1;
    if (take) begin
      n_wbq++;
      if (n_wbq > CRED) fail($sformatf("token with %0d tokens waiting for credits", n_wbq - 1));
      credit_due.push_back(cyc + $urandom_range(cred_min, cred_max));
    end
    vif.res_credit = credit_due.size() > 0 && credit_due[0] <= cyc;
    if (vif.res_credit) begin
      void'(credit_due.pop_front());
      n_wbq--;
    end
    // read data of the grant VRF_RD_LAT cycles ago
    vrd.start(cyc);
    begin
      bit v;
      pip_pkg::pip_eg_t d;
      vrd.response(0, v, d);
      vif.rrsp.valid = v;
      if (v) begin
        vif.rrsp.data = d;
      end else begin
        for (int unsigned l = 0; l < NL; l++) vif.rrsp.data[l] = {$urandom(), $urandom()};
      end
    end
    vif.v0 = v0_copy();
    // o_idle: low from the cycle after an acceptance to the cycle of the last token
    busy   = 1'b0;
    foreach (sb.list[k]) begin
      perm_insn e;
      e = sb.list[k];
      if (e.kind == perm_insn::KIND_PERM && e.cyc_accept < cyc && !(e.last_seen &&
                                                                    e.cyc_last < cyc))
        busy = 1'b1;
    end
    if (busy && vif.idle === 1'b1) fail("o_idle high while an instruction is in the unit");
    // issue, in program order, one per cycle
    can_iss = 1'b0;
    if (offer == null && sb.list.size() < SBD && $urandom_range(
            99
        ) < p_iss && (mode != "latency" || (vif.idle && sb.list.size() == 0 && n_wbq == 0))) begin
      if (mode != "throughput") refill();
      can_iss = 1'b1;
    end
    if (can_iss && prog.size() > 0) begin
      if (prog[0].kind == perm_insn::KIND_PERM) begin
        offer = prog.pop_front();
        offer.sb_id = next_sb;
      end else begin
        perm_insn e;
        e = prog.pop_front();
        e.sb_id = next_sb++;
        sb.load_other(e);
        sb.list.push_back(e);
      end
    end
    vif.iss_valid = offer != null;
    vif.iss = (offer != null) ? iss_of(offer) : pip_pkg::pip_iss_t'('x);
    #4;
    if (vif.iss_valid && vif.iss_ready) begin
      offer.accepted   = 1'b1;
      offer.cyc_accept = cyc;
      sb.load_perm(offer);
      sb.list.push_back(offer);
      next_sb++;
      offer = null;
    end
    // hazard check
    q = vif.hz_req;
    vif.hz_ok = answer_hazard(q);
    prev_hz = q;
    prev_ok = vif.hz_ok;
    // VRF read port
    rq = vif.rreq;
    if (prev_rreq.valid && !prev_rgnt && rq != prev_rreq) begin
      fail($sformatf("o_rreq changed or dropped before its grant: %p -> %p", prev_rreq, rq));
    end
    gnt = 1'b0;
    rp_i = null;
    rp_role = 0;
    rp_word = 0;
    if (rq.valid === 1'b1) begin
      perm_insn me;
      me = find(rq.sb_id);
      if (me == null || me.kind != perm_insn::KIND_PERM || !me.accepted || me.done) begin
        fail($sformatf("VRF read of scoreboard entry %0d, which PERM does not execute", rq.sb_id));
      end else if ($urandom_range(99) < p_gnt) begin
        gnt = 1'b1;
        check_read(me, rq);
        me.rd_at.push_back(cyc);
        vrd.grant(0, int'(rq.word));
        rp_i = me;
        rp_role = int'(rq.role);
        rp_word = int'(rq.word);
      end
    end
    vif.rgnt  = gnt;
    prev_rreq = rq;
    prev_rgnt = gnt;
    vrd.before_write(vrf);
    // progress of the cycle, visible from the next one
    other_progress(act);
    if (take) take_token(r);
    if (rp_i != null) begin
      string o;
      o = sb.read_progress(rp_i, int'(rp_role), int'(rp_word));
      if (o != "") fail($sformatf("%s: %s", rp_i.describe(), o));
    end
    foreach (act[k]) other_apply(act[k]);
    vrd.after_write(vrf);
    if (take || act.size() != 0 || (sb.list.size() == 0 && offer == null &&
                                    (prog.size() == 0 || p_iss != 0)))
      last_event = cyc;
    if (cyc - last_event > 5000) begin
      fail("no token and no progress for 5000 cycles");
      foreach (sb.list[k]) if (k < 4) $display("  pending: %s", sb.list[k].describe());
      report();
      $fatal(1, "TEST FAILED: %0d errors (the unit stopped)", errors);
    end
    while (sb.list.size() > 0 && sb.list[0].done) begin
      perm_insn i;
      i = sb.list.pop_front();
      if (i.kind == perm_insn::KIND_PERM) begin
        skip_equal(i);
        if (i.plan_ok && (i.n_chk != i.chk_idx.size() || i.n_rd != i.rd_idx.size())) begin
          fail($sformatf(
               "%0d of %0d hazard checks and %0d of %0d VRF reads seen for %s",
               i.n_chk,
               i.chk_idx.size(),
               i.n_rd,
               i.rd_idx.size(),
               i.describe()
               ));
        end
        if (mode == "latency") lat.check(i);
        if (mode == "latency" || phase == 3) lat.check_slide_rate(i, int'(cred_min));
        while (lat.errs.size() != 0) fail(lat.errs.pop_front());
      end
    end
  endtask

  task reset();
    vif.rst_n = 1'b0;
    vif.iss_valid = 1'b0;
    vif.hz_ok = 1'b1;
    vif.res_credit = 1'b0;
    vif.rgnt = 1'b0;
    vif.rrsp = '0;
    vif.v0 = '0;
    prev_hz = '0;
    prev_ok = 1'b1;
    prev_rreq = '0;
    prev_rgnt = 1'b0;
    vrd.clear();
    repeat (3) @(posedge vif.clk);
    #1;
    vif.rst_n = 1'b1;
  endtask

  // Reset in the middle of traffic (doc/units/perm.rst, "Reset, idle"): everything in flight
  // is dropped and the credits are restored; the bench starts again from a new register state
  // in its VRF and the model, and o_idle must be high in the first cycle after the reset.
  task reset_traffic();
    reset();
    sb.list.delete();
    prog.delete();
    offer = null;
    credit_due.delete();
    n_wbq = 0;
    pip_model_dpi_pkg::pip_model_reset(h);
    init_state();
    last_event = cyc;
    n_resets++;
    @(posedge vif.clk);
    #1;
    if (vif.idle !== 1'b1) fail("o_idle low after a reset");
  endtask

  // Percentages of cycles with an issue offered, a hazard check passed, a read granted and
  // other-unit progress.
  function void knobs(int unsigned iss, int unsigned ok, int unsigned gnt, int unsigned ph);
    p_iss = iss;
    p_ok  = ok;
    p_gnt = gnt;
    p_ph  = ph;
  endfunction

  task drain();
    knobs(0, 100, 100, 100);
    for (int unsigned c = 0; c < 3000 && (sb.list.size() > 0 || offer != null); c++) step();
    repeat (12) step();
  endtask

  task run(int unsigned n);
    if (mode == "random") begin
      for (int op = 0; op < perm_gen::NOPS; op++) begin
        for (int lm = 0; lm < 7; lm++) sweep.push_back(op * 8 + lm);
      end
      sweep.shuffle();
    end
    if (!seq_vrf_rd#(1)::latency_known())
      fail($sformatf("VRF_RD_LAT %0d: the bench knows 2 and 3", RDL));
    phase = -1;
    reset();
    init_state();
    cred_min = rnd ? 1 : lat.W_BENCH;
    cred_max = lat.W_BENCH;
    knobs(100, 100, 100, 100);
    p_other = 20;
    p_shape = 40;
    if (mode == "throughput") begin
      for (phase = 0; phase < 4; phase++) begin
        // Sensor-Hub's one-word vcpop issues one instruction per cycle, which SB_DEPTH limits;
        // its longest slide has 8 tokens, which the credits never limit
        if (phase != 0 && phase != 2 && pip_pkg::DLEN == pip_cfg_pkg::VLEN) continue;
        ph_new   = 0;
        ph_gaps  = 0;
        ph_steps = 0;
        knobs(100, 100, 100, p_ph);
        for (int unsigned k = 0; k < n; k++) begin
          refill();
          ph_steps += prog[0].chk_idx.size();
          while (prog.size() != 0) step();
          // long slides one at a time, credits back after W_BENCH and W_BENCH + 2 cycles
          while (phase == 3 && sb.list.size() != 0) step();
          if (phase == 3) begin
            cred_min = lat.W_BENCH + 2 * ((k + 1) % 2);
            cred_max = cred_min;
          end
        end
        drain();
        if (phase != 3) begin
          $display("perm throughput phase %0d: %0d steps checked in %0d cycles, %0d gaps", phase,
                   ph_new, ph_last - ph_first + 1, ph_gaps);
        end
        if (phase == 3) begin
          $display("perm throughput: %0d long slides, cycles from token 0 to token %0d: %p",
                   lat.n_slide_rate, CRED, lat.slide_gap);
          if (lat.n_slide_rate != n)
            fail($sformatf("%0d of %0d long slides measured", lat.n_slide_rate, n));
          continue;
        end
        if (ph_new != ph_steps || ph_gaps != 0 || ph_last - ph_first + 1 != ph_new) begin
          fail($sformatf(
               "throughput phase %0d: %0d of %0d steps in %0d cycles (%0d gaps)",
               phase,
               ph_new,
               ph_steps,
               ph_last - ph_first + 1,
               ph_gaps
               ));
        end
      end
      phase = -1;
    end else begin
      while (n_perm < n) begin
        if (mode == "reset" && cyc % 1500 == 700) reset_traffic();
        if (rnd && cyc % 300 == 0) begin
          knobs($urandom_range(20, 100), $urandom_range(30, 100), $urandom_range(30, 100),
                $urandom_range(10, 90));
          cred_max = $urandom_range(1, 6);
        end
        step();
        if (cyc > 600 * n + 20000) begin
          fail("time-out: instructions do not complete");
          break;
        end
      end
      drain();
    end
    if (sb.list.size() != 0 || offer != null) begin
      fail($sformatf("%0d instructions never completed", sb.list.size()));
      foreach (sb.list[k]) if (k < 3) $display("  pending: %s", sb.list[k].describe());
    end
    if (vif.idle !== 1'b1) fail("o_idle low after all instructions completed");
    report();
  endtask

  function void report();
    pip_pkg::pip_perm_op_e op;
    int unsigned n_op;
    n_op = 0;
    op   = op.first();
    forever begin
      bit seen;
      seen = 0;
      for (int s = 0; s < 4; s++) seen |= cov_op_sew.exists(int'(op) * 4 + s);
      if (seen) n_op++;
      else if (mode == "random") fail($sformatf("%s never generated", op.name()));
      // every LMUL at which the operation has a legal SEW (SEW <= LMUL x ELEN)
      for (int lm = -3; lm <= 3 && mode == "random"; lm++) begin
        int min_sew;
        min_sew = gen.is_fp(op) ? 2 : 0;
        if (lm < 0 && min_sew > 3 + lm) continue;
        if (!cov_op_lmul.exists(int'(op) * 8 + (lm & 7))) begin
          fail($sformatf("%s never generated at LMUL 2^%0d", op.name(), lm));
        end
      end
      if (op == op.last()) break;
      op = op.next();
    end
    if (mode == "random" && (cov_lmul.num() != 7 || cov_pol.num() != 4 || n_empty == 0 ||
                              n_masked == 0 || n_vstart == 0 || cov_off.num() != 4 ||
                              cov_idx.num() != 2 || n_other == 0 || n_fflags == 0)) begin
      fail($sformatf(
           {
             "coverage: %0d LMUL, %0d policies, %0d empty, %0d masked, %0d vstart,",
             " %0d offset classes, %0d index classes, %0d other-unit, %0d with fflags"
           },
           cov_lmul.num(),
           cov_pol.num(),
           n_empty,
           n_masked,
           n_vstart,
           cov_off.num(),
           cov_idx.num(),
           n_other,
           n_fflags
           ));
    end
    $display("perm %s: %0d cycles, %0d PERM instructions (%0d tries), %0d other-unit (%0d shaping)",
             mode, cyc, n_perm, gen.n_perm_tries, n_other, n_shape);
    $display("perm %s: %0d tokens, %0d words checked, %0d scalar results, %0d with fflags", mode,
             n_tokens, n_words, n_xres, n_fflags);
    $display("perm %s: %0d ops, %0d (op, SEW), %0d (op, LMUL), %0d empty, %0d masked, %0d vstart",
             mode, n_op, cov_op_sew.num(), cov_op_lmul.num(), n_empty, n_masked, n_vstart);
    $display("perm %s: %0d hazard checks, %0d reads, %0d blocked, %0d refused at random", mode,
             n_steps_chk, n_reads, n_hz_block, n_hz_hold);
    if (mode == "reset") begin
      $display("perm reset: %0d resets in traffic", n_resets);
      if (n_resets == 0) fail("no reset in traffic");
    end
    if (mode == "latency") begin
      lat.report();
      while (lat.errs.size() != 0) fail(lat.errs.pop_front());
    end
    foreach (err_kind[k]) $display("perm %s: %0d errors of kind '%s'", mode, err_kind[k], k);
    $display("perm %s: %0d errors", mode, errors);
  endfunction
endclass
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
