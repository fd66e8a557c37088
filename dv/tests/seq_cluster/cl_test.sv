// cl_test: pip_seq for the shared cluster's channels (CH = 1: ARITH1, integer multiply and
// iterative divide/square root; CH = 2: ARITH2, FMA and FP miscellaneous) with one
// pip_cluster_lane per lane and pip_cluster_a1, checked against the reference model
// (the sequencer and shared cluster specifications). It reuses seq_test (the ARITH0 bench): the
// scheduler (in-order issue, at most SB_DEPTH executing), the hazard responder (cl_sb: the
// scheduler specification's ranges and progress pointers with RAW, WAW, WAR and the v0 rules,
// combined with seq_test's exact-word RAW/WAW check; random stalls), the VRF
// (random grants, data VRF_RD_LAT cycles after the grant, seq_vrf_rd) and the writeback
// (per-byte merge, result credits after a random delay). Every token is checked as there
// (seq_tok): instruction, element
// order, whole-word lane enables, the merged word against the model's value of that EG, no
// word the model does not write, vxsat; in addition every instruction's fflags (OR of its
// tokens) against the model's, and xres = 0; every lane response against the model's element
// semantics (ARITH2: pip_model_fu_pkg::fp_expect; ARITH1: imul_ref for the multiplier and
// div_ref for the divider, probes of the RVV instruction each micro-op implements over DPI).
// In random mode two ARITH1 instructions in SAT_EVERY are forced (forced_a1): a vsmul.vx that
// saturates and a vfdiv.vf that raises OF, UF, DZ, NV or NX in turn.
// Functional-unit bus checks (lane 0 of the channel, every cycle): no micro-op in a cycle after
// one with i_fu_ready low; one response per micro-op, in order, the multiplier's 3 and ARITH2's
// 5 cycles after it; ARITH1: no micro-op in the cycle after an iterative one nor before the
// iterative one's response, divider responses at least 4 cycles after the request, and
// i_fu_ready low in the cycle after a hold of lane 0's multiplier.
// Modes: "random" (sweep of every encoding x SEW x LMUL, then a random stream; random
// hazards, grants, credit delays, ARITH2 i_fu_ready, register reseeds with FP corner values;
// +scalar=1 adds lane 0's scalar slots, cl_scalar), "latency" (one instruction at a time into
// an idle channel: issue to first hazard check 2 cycles, hazard check to first token
// 5 + L cycles with a vector read, 3 + L without, L = 3 or 5), "throughput" (independent
// vfmacc.vv / vmacc.vv back to back, no stall, credits back 2 cycles after each token as the
// writeback returns them: one micro-op per cycle in the hazard stage, on the functional-unit
// bus and on the result port, across instruction boundaries).
class cl_test extends seq_test;
  typedef struct packed {
    logic        iter;
    int unsigned cyc;
  } fu_out_t;

  typedef pip_valu_pkg::pip_fu_req_t [NL-1:0] req_eg_t;

  virtual seq_if vif_idle;  // the other channel, held idle (null: it runs its own test)
  virtual cl_if cif;
  int unsigned ch;
  cl_gen cgen;
  cl_scalar sc;
  cl_sb csb;  // hazard model
  imul_ref iref;  // ARITH1 multiplier responses: the reference model over DPI
  div_ref dref;  // ARITH1 divider responses: the reference model over DPI
  int unsigned n_a1_checked;
  bit use_scalar;
  int unsigned lat_fu;
  int unsigned p_rdy;
  int unsigned p_reseed;

  // functional-unit bus monitor
  bit rdy_prev;
  bit iter_prev;
  int unsigned iter_rsp_cyc;
  fu_out_t fu_out[$];
  req_eg_t fu_req_q[$];  // the lanes' requests of fu_out
  int unsigned n_fu_checked;
  int unsigned n_fu_bad;
  int unsigned n_idle_flags;  // lane-cycles without a response whose fflags/vxsat are not 0
  bit [4:0] acc_fflags;  // OR of the responses since the last token (2-state: starts at 0)
  bit acc_vxsat;
  int unsigned n_fu_req;
  int unsigned fu_first;
  int unsigned fu_last;
  int unsigned n_res_tok;
  int unsigned res_first;
  int unsigned res_last;

  // errors by kind (each kind prints its first max_print messages)
  int unsigned n_err_kind[string];
  int unsigned max_print;

  // statistics and coverage
  int unsigned n_iter;
  int unsigned iter_lat_min;
  int unsigned iter_lat_max;
  int unsigned n_rdy_low;
  int unsigned n_hold;
  int unsigned n_reseed;
  int unsigned n_unboxed;
  int unsigned n_div_mul;
  int unsigned n_flag_insn;
  int unsigned cov_fflag[5];
  int unsigned cov_frm[8];
  int unsigned cov_vxrm_smul[4];
  int unsigned n_vxsat;
  localparam int unsigned SAT_EVERY = 100;  // random mode, ARITH1: one saturating vsmul per 100
  int unsigned n_forced_sat;
  int unsigned n_forced_fl;  // forced FP divides that raise one flag each (forced_a1)
  bit prev_iter_insn;

  function new(virtual seq_if inst_vif, virtual seq_if inst_idle, virtual cl_if inst_cif,
               int unsigned channel, string inst_mode, bit scalar, bit sweep);
    int unsigned l;
    super.new(inst_vif, inst_mode);
    vif_idle = inst_idle;
    cif = inst_cif;
    ch = channel;
    use_scalar = scalar;
    cgen = new(h, ch, sweep);
    // +lmul=<1|2|4|8>: LMUL of the throughput stream
    if ($value$plusargs("lmul=%d", l)) cgen.lmul_stream = $clog2(l);
    sc  = new(cif, ch);
    csb = new();
    if (ch == 1) begin
      iref = new();
      dref = new();
    end
    lat_fu = (ch == 1) ? 3 : 5;
    p_rdy = 100;
    p_reseed = 0;
    iter_lat_min = '1;
    if (!$value$plusargs("max_print=%d", max_print)) max_print = 10;
  endfunction

  function void fail_k(string kind, string what);
    errors++;
    if (!n_err_kind.exists(kind)) n_err_kind[kind] = 0;
    n_err_kind[kind]++;
    if (n_err_kind[kind] <= max_print)
      $display("%0t seq cycle %0d: [%s] %s", $time, cyc, kind, what);
  endfunction

  function void fail(string what);
    fail_k("other", what);
  endfunction

  static function cl_insn as_cl(seq_insn i);
    cl_insn c;
    if (!$cast(c, i)) return null;
    return c;
  endfunction

  // Random register state, identical in the bench VRF and the model, drawn for FP corners.
  function void init_state();
    for (int unsigned w = 0; w < NW; w++) begin
      for (int unsigned l = 0; l < NL; l++) begin
        logic [63:0] v;
        v = cl_fpval::lane_word(ch == 1);
        vrf[w][l] = v;
        pip_model_dpi_pkg::pip_model_set_vreg_word(h, int'(w / EGS), int'(w % EGS), int'(l), v);
      end
    end
  endfunction

  // New values for one register that no issued or offered instruction reads or writes: the
  // model has executed those already, and later ones see the new state in both places.
  function void reseed();
    logic [31:0] used;
    int unsigned r;
    used = '0;
    foreach (inflight[k]) used |= as_cl(inflight[k]).regs;
    if (offer != null) used |= as_cl(offer).regs;
    r = $urandom_range(31);
    if (used[r]) return;
    for (int unsigned j = 0; j < EGS; j++) begin
      for (int unsigned l = 0; l < NL; l++) begin
        logic [63:0] v;
        v = cl_fpval::lane_word(ch == 1);
        vrf[r*EGS+j][l] = v;
        pip_model_dpi_pkg::pip_model_set_vreg_word(h, int'(r), int'(j), int'(l), v);
      end
    end
    n_reseed++;
  endfunction

  // The lowest register (v1 .. v31) that no issued or offered instruction reads or writes, or
  // -1: the bench may give it new values in its VRF and in the model (as reseed does).
  function int free_reg();
    logic [31:0] used;
    used = '0;
    foreach (inflight[k]) used |= as_cl(inflight[k]).regs;
    if (offer != null) used |= as_cl(offer).regs;
    for (int k = 1; k < 32; k++) if (!used[k]) return k;
    return -1;
  endfunction

  // Every lane word of register r set to v, in the bench VRF and in the model.
  function void fill_reg(int r, logic [63:0] v);
    for (int unsigned j = 0; j < EGS; j++) begin
      for (int unsigned l = 0; l < NL; l++) begin
        vrf[r*EGS+j][l] = v;
        pip_model_dpi_pkg::pip_model_set_vreg_word(h, r, int'(j), int'(l), v);
      end
    end
  endfunction

  // An ARITH1 instruction whose outcome does not depend on the seed, on a free register r
  // (free_reg) filled with one value per element, LMUL 1, vl = VLMAX, unmasked, random
  // policies, vxrm and frm (0..4); returns 0 when no register is free.
  // - sat = 1: vsmul.vx with every element and the scalar -2^(SEW-1), the one product that
  //   saturates (RISC-V "V" Vector Extension 1.0, section 12.3), SEW stepping through 8..64;
  // - sat = 0: vfdiv.vf at FP32 that raises one FP flag in turn (IEEE 754, section 7): OF
  //   (largest finite / 0.5), UF (smallest normal / 2^24), DZ (1 / 0), NV (0 / 0), NX (1 / 3).
  function bit forced_a1(bit sat, output pip_pkg::pip_disp_t d, output pip_pkg::pip_dec_t dec);
    logic [2:0] sew;
    logic [63:0] v;
    logic [31:0] el;
    logic [31:0] scal;
    int r;
    d   = '0;
    dec = '0;
    r   = free_reg();
    if (r < 0) return 1'b0;
    if (sat) begin
      sew = 3'(n_forced_sat % 4);
      v   = '0;
      for (int unsigned e = 0; e < 64 / (8 << sew); e++) v |= 64'(1) << ((8 << sew) * (e + 1) - 1);
      d.insn = {
        pip_isa_pkg::F6_VSMUL,
        1'b1,
        5'(r),
        5'd10,
        pip_isa_pkg::F3_OPIVX,
        5'($urandom_range(31)),
        pip_isa_pkg::OPC_OP_V
      };
      d.opa = 64'(1) << ((8 << sew) - 1);
    end else begin
      sew = pip_isa_pkg::SEW_32;
      case (n_forced_fl % 5)
        0: begin  // OF
          el   = 32'h7f7f_ffff;
          scal = 32'h3f00_0000;
        end
        1: begin  // UF
          el   = 32'h0080_0000;
          scal = 32'h4b80_0000;
        end
        2: begin  // DZ
          el   = 32'h3f80_0000;
          scal = 32'h0000_0000;
        end
        3: begin  // NV
          el   = 32'h0000_0000;
          scal = 32'h0000_0000;
        end
        default: begin  // NX
          el   = 32'h3f80_0000;
          scal = 32'h4040_0000;
        end
      endcase
      v = {el, el};
      d.insn = {
        pip_isa_pkg::F6_VFDIV,
        1'b1,
        5'(r),
        5'd10,
        pip_isa_pkg::F3_OPFVF,
        5'($urandom_range(31)),
        pip_isa_pkg::OPC_OP_V
      };
      d.opa = {32'hffff_ffff, scal};
    end
    fill_reg(r, v);
    d.vtype.vsew = sew;
    d.vtype.vlmul = pip_isa_pkg::LMUL_1;
    d.vtype.vta = 1'($urandom());
    d.vtype.vma = 1'($urandom());
    d.vl = pip_pkg::pip_vl_t'(int'(pip_cfg_pkg::VLEN) >> (3 + sew));
    d.vxrm = 2'($urandom());
    d.frm = 3'($urandom_range(4));
    d.priv = 2'd3;
    dec = pip_model_dpi_pkg::pip_model_decode_disp(h, d);
    if (!cgen.keep(dec)) begin
      fail($sformatf(
           "forced instruction %h at SEW %0d is not a legal ARITH1 instruction", d.insn, 8 << sew));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function int unsigned stream_uops(seq_insn i);
    return EGS << i.d.vtype.vlmul;
  endfunction

  // Next instruction: generated, executed by the model in program order.
  function seq_insn make_insn();
    cl_insn i;
    longint unsigned seq;
    int nw;
    bit iter;
    i = new();
    i.ch = ch;
    if (mode == "throughput") begin
      cgen.next_stream(n_insn, i.d, i.dec);
      n_uops += stream_uops(i);
    end else if (ch == 1 && mode == "random" && n_insn % SAT_EVERY == SAT_EVERY / 2 && forced_a1(
            1'b1, i.d, i.dec
        )) begin
      n_forced_sat++;
    end else if (ch == 1 && mode == "random" && n_insn % SAT_EVERY == 0 && n_insn != 0 && forced_a1(
            1'b0, i.d, i.dec
        )) begin
      n_forced_fl++;
    end else begin
      cgen.next(i.d, i.dec);
    end
    seq = pip_model_dpi_pkg::pip_model_execute_disp(h, i.d, 1'b1);
    if (seq == pip_model_dpi_pkg::PIP_MODEL_PROBE) fail("model did not commit");
    if (pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_TRAP) != 0) begin
      fail($sformatf("model trapped on %s", i.describe()));
    end
    nw = int'(pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_NUM_WRITES));
    for (int k = 0; k < nw; k++) begin
      int w;
      pip_pkg::pip_eg_t v;
      w = pip_model_dpi_pkg::pip_model_res_write_reg(h, seq, k) * int'(EGS) +
          pip_model_dpi_pkg::pip_model_res_write_eg(h, seq, k);
      for (int unsigned l = 0; l < NL; l++) begin
        v[l] = pip_model_dpi_pkg::pip_model_res_write_lane(h, seq, k, int'(l));
      end
      i.exp_word[w] = v;
      if (w < int'(EGS)) i.writes_v0 = 1'b1;
    end
    i.exp_vxsat  = pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_VXSAT) != 0;
    i.exp_fflags = 5'(pip_model_dpi_pkg::pip_model_res(h, seq, pip_model_dpi_pkg::RES_FFLAGS));
    pip_model_dpi_pkg::pip_model_release_before(h, seq);
    i.v0_rd = !i.dec.vm;
    i.last_word = -1;
    i.set_regs();
    csb.load(i);
    n_insn++;
    if (nw == 0) n_empty++;
    if (!i.dec.vm) n_masked++;
    if (i.d.vstart != 0 && i.d.vstart < i.d.vl) n_vstart++;
    if (i.dec.fp && i.dec.src1 == pip_pkg::SRC1_XREG && i.d.vtype.vsew == pip_isa_pkg::SEW_32 &&
        i.d.opa[63:32] != 32'hFFFF_FFFF)
      n_unboxed++;
    if (i.exp_fflags != 0) n_flag_insn++;
    for (int b = 0; b < 5; b++) if (i.exp_fflags[b]) cov_fflag[b]++;
    if (i.dec.fp) cov_frm[i.d.frm]++;
    if (ch == 1 && i.dec.op == 7'(pip_pkg::MUL_SMUL)) cov_vxrm_smul[i.d.vxrm]++;
    if (i.exp_vxsat) n_vxsat++;
    iter = ch == 1 && i.dec.op >= 7'(pip_pkg::MUL_DIV);
    if (prev_iter_insn && !iter) n_div_mul++;
    prev_iter_insn = iter;
    cov_op_sew[int'(i.dec.op)*4+int'(i.d.vtype.vsew)]++;
    cov_lmul[int'(i.d.vtype.vlmul)]++;
    cov_pol[int'({i.d.vtype.vta, i.d.vtype.vma})]++;
    return i;
  endfunction

  // ---- writeback side: one token
  function void take_token(pip_pkg::pip_res_t r);
    cl_insn i;
    string msg;
    bit wrote;
    pip_pkg::pip_eg_t v;
    i = as_cl(find(r.sb_id));
    n_tokens++;
    if (!r.valid) return;
    if (i == null) begin
      fail($sformatf("token of scoreboard entry %0d, which is not executing", r.sb_id));
      return;
    end
    if (i.n_tokens == 0) i.cyc_res = cyc;
    i.n_tokens++;
    if (inflight[0] != i)
      fail($sformatf("token of %s before an older instruction finished", i.describe()));
    if (r.xres != 0) fail($sformatf("token xres %h of %s", r.xres, i.describe()));
    i.vxsat_seen |= r.vxsat;
    i.fflags_seen |= r.fflags;
    case (seq_tok::check(
        i, r, 1'b0, msg, wrote, v
    ))
      seq_tok::TOK_FORM: fail(msg);
      seq_tok::TOK_VALUE: fail_k("word", msg);
      default: ;
    endcase
    if (wrote) begin
      n_words++;
      vrf[r.word] = v;  // applied at the end of this cycle: the caller reads before it
    end
    csb.write_progress(i, int'(r.word));
    if (r.last) begin
      msg = seq_tok::check_last(i);
      if (msg != "") fail(msg);
      if (i.vxsat_seen != i.exp_vxsat) begin
        fail($sformatf("vxsat %b of %s, expected %b", i.vxsat_seen, i.describe(), i.exp_vxsat));
      end
      if (i.fflags_seen !== i.exp_fflags) begin
        fail_k("fflags", $sformatf(
               "fflags %b of %s, expected %b", i.fflags_seen, i.describe(), i.exp_fflags));
      end
      i.done = 1'b1;
      n_done++;
    end
  endfunction

  // ---- scoreboard side: the hazard answer of the cycle from cl_sb (ranges and progress
  // pointers, RAW, WAW, WAR and the v0 rules, as the scheduler specification gives them),
  // combined with seq_test's exact-word check (RAW and WAW on the words an older instruction
  // still has to write; v0 also for an older masked instruction with an empty body): a
  // micro-op proceeds only when both let it, then at random (p_ok).
  function void cl_answer_hazard();
    vif.hz_ok = 1'b0;
    if (vif.hz_req.valid === 1'b1) begin
      cl_insn me = as_cl(find(vif.hz_req.sb_id));
      if (hz_first == 0) hz_first = cyc;
      hz_last = cyc;
      if (me == null) begin
        fail($sformatf(
             "hazard request of scoreboard entry %0d, which is not executing", vif.hz_req.sb_id));
        return;
      end
      if (!csb.blocked(
              inflight, me, vif.hz_req
          ) && hazard_free(
              vif.hz_req
          ) && $urandom_range(
              99
          ) < p_ok) begin
        vif.hz_ok = 1'b1;
      end else begin
        n_hz_stall++;
      end
    end
  endfunction

  // ---- functional-unit bus of lane 0, sampled in the current cycle before any drive
  function void monitor();
    bit rq;
    bit rs;
    bit it;
    if (ch == 1) begin
      rq = cif.a1_req_valid === 1'b1;
      rs = cif.a1_rsp_valid === 1'b1;
      it = rq && cif.a1_req_op >= 7'(pip_pkg::MUL_DIV);
      if ($isunknown({cif.a1_req_valid, cif.a1_rsp_valid, cif.a1_ready}))
        fail("ARITH1 functional-unit valid or ready unknown");
      // hold of lane 0's multiplier in the previous cycle: i_fu_ready low now
      if (cif.s_mul_hold === 1'b1) begin
        n_hold++;
        if (cif.a1_ready !== 1'b0) fail("i_fu_ready high in the cycle after a multiplier hold");
      end
    end else begin
      rq = cif.a2_req_valid === 1'b1;
      rs = cif.a2_rsp_valid === 1'b1;
      it = 1'b0;
      if ($isunknown({cif.a2_req_valid, cif.a2_rsp_valid}))
        fail("ARITH2 functional-unit valid unknown");
    end
    // Fields of an invalid response are don't-care (the pipelined units reset only their
    // valid flags); counted to explain flag errors in the tokens.
    for (int unsigned l = 0; l < NL; l++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      pip_valu_pkg::pip_fu_rsp_t x;  // valid and flags only
      /* verilator lint_on UNUSEDSIGNAL */
      x = (ch == 1) ? cif.a1_rsp_l[l] : cif.a2_rsp_l[l];
      if (x.valid !== 1'b1 && (x.fflags != 0 || x.vxsat != 0)) n_idle_flags++;
    end
    if (rs) begin
      if (fu_out.size() == 0) begin
        fail("functional-unit response without a micro-op");
      end else begin
        fu_out_t o;
        int unsigned lat;
        o   = fu_out.pop_front();
        lat = cyc - o.cyc;
        check_fu_rsp(fu_req_q.pop_front());
        for (int unsigned l = 0; l < NL; l++) begin
          acc_fflags |= (ch == 1) ? cif.a1_rsp_l[l].fflags : cif.a2_rsp_l[l].fflags;
          acc_vxsat |= ((ch == 1) ? cif.a1_rsp_l[l].vxsat : cif.a2_rsp_l[l].vxsat) != 0;
        end
        if (o.iter) begin
          if (lat < 4) fail($sformatf("divider response %0d cycles after its micro-op", lat));
          if (lat < iter_lat_min) iter_lat_min = lat;
          if (lat > iter_lat_max) iter_lat_max = lat;
          iter_rsp_cyc = cyc;
        end else if (lat != lat_fu) begin
          fail($sformatf(
               "functional-unit response %0d cycles after its micro-op, expected %0d", lat, lat_fu
               ));
        end
      end
    end
    if (rq) begin
      if (!rdy_prev) fail("micro-op sent although i_fu_ready was low in the cycle before");
      if (iter_prev) fail("micro-op sent in the cycle after an iterative micro-op");
      foreach (fu_out[k]) begin
        if (fu_out[k].iter) begin
          fail("micro-op sent while an iterative micro-op waits for its response");
          break;
        end
      end
      if (it && iter_rsp_cyc == cyc)
        fail("iterative micro-op sent in the cycle the previous one's result is taken");
      fu_out.push_back('{iter: it, cyc: cyc});
      begin
        req_eg_t q;
        for (int unsigned l = 0; l < NL; l++) q[l] = (ch == 1) ? cif.a1_req_l[l] : cif.a2_req_l[l];
        fu_req_q.push_back(q);
      end
      n_fu_req++;
      if (fu_first == 0) fu_first = cyc;
      fu_last = cyc;
      if (it) n_iter++;
    end
    iter_prev = it;
  endfunction

  // Responses of one micro-op in every lane: no flag or vxsat outside the active elements
  // (shared cluster specification, "Operations"); integer multiply and divide raise no flag; ARITH2
  // responses equal the model's element functions (pip_model_fu_pkg::fp_expect) on the
  // active elements, which tells a unit error from a sequencer error.
  function void check_fu_rsp(req_eg_t q);
    for (int unsigned l = 0; l < NL; l++) begin
      pip_valu_pkg::pip_fu_req_t rq;
      pip_valu_pkg::pip_fu_rsp_t rs;
      string what;
      rq   = q[l];
      rs   = (ch == 1) ? cif.a1_rsp_l[l] : cif.a2_rsp_l[l];
      what = "";
      if (rs.valid !== 1'b1) what = "no response in this lane";
      else if ((rs.vxsat & ~rq.eact) != 0) what = "vxsat of an inactive element";
      else if (rq.eact == 0 && rs.fflags != 0) what = "fflags without an active element";
      else if (ch == 1 && rq.op < 7'(pip_pkg::MUL_FDIV) && rs.fflags != 0)
        what = "fflags of an integer operation";
      else if (ch == 1 && rq.op < 7'(pip_pkg::MUL_DIV)) begin
        // multiplier: the element semantics of the RVV instruction it implements (imul_ref)
        imul_item it = new();
        it.req = rq;
        n_a1_checked++;
        if (!iref.predict(it)) what = "the model refused the mapped instruction";
        else if (((rs.data ^ it.exp.data) & it.dmask) != 0 || rs.vxsat !== it.exp.vxsat) begin
          what = $sformatf(
              "data %h vxsat %b, model %h vxsat %b (active bits %h)",
              rs.data,
              rs.vxsat,
              it.exp.data,
              it.exp.vxsat,
              it.dmask
          );
        end
      end else if (ch == 1) begin
        // divider: integer and FP divide, remainder and square root (div_ref)
        div_item it = new();
        it.req = rq;
        n_a1_checked++;
        if (!dref.predict(it)) what = "the model refused the mapped instruction";
        else if (((rs.data ^ it.exp_data) & it.dmask) != 0 || rs.fflags != it.exp_flags) begin
          what = $sformatf(
              "data %h fflags %b, model %h fflags %b (active bits %h)",
              rs.data,
              rs.fflags,
              it.exp_data,
              it.exp_flags,
              it.dmask
          );
        end
      end else if (ch == 2) begin
        /* verilator lint_off UNUSEDSIGNAL */
        pip_model_fu_pkg::fp_exp_t x;  // the per-element results are not needed here
        /* verilator lint_on UNUSEDSIGNAL */
        x = pip_model_fu_pkg::fp_expect(rq);
        n_fu_checked++;
        if (((rs.data ^ x.data) & x.data_mask) != 0 || ((rs.ebit ^ x.ebit) & x.ebit_mask) != 0 ||
            rs.fflags != x.fflags) begin
          what = $sformatf(
              "data %h ebit %b fflags %b, model %h ebit %b fflags %b (data mask %h)",
              rs.data,
              rs.ebit,
              rs.fflags,
              x.data,
              x.ebit,
              x.fflags,
              x.data_mask
          );
        end
      end
      if (what != "") begin
        n_fu_bad++;
        fail_k("unit", {
               $sformatf(
                   "lane %0d response to %s sew %0d a_ext %0d b_ext %0d ebit %b eact %b frm %0d",
                   l,
                   op_str(
                       rq.op
                   ),
                   rq.sew,
                   rq.a_ext,
                   rq.b_ext,
                   rq.ebit,
                   rq.eact,
                   rq.frm
               ),
               $sformatf(" a %h b %h c %h: %s", rq.a, rq.b, rq.c, what)
               });
      end
    end
  endfunction

  function string op_str(logic [6:0] op);
    cl_insn t;
    t = new();
    t.ch = ch;
    t.dec.op = op;
    return t.op_name();
  endfunction

  task step();
    pip_pkg::pip_res_t r;
    bit take;
    int unsigned dly;
    @(posedge vif.clk);
    #1;
    cyc++;
    // results of the cycle: a token leaves one cycle after the response of its emitting
    // micro-op and carries the OR of the flags of the responses it covers (the sequencer
    // specification, "Pipeline and timing", "Result stage and byte enables")
    r = vif.res;
    take = r.valid === 1'b1;
    if ($isunknown(r.valid)) fail("o_res.valid unknown");
    if (take) begin
      if (r.fflags !== acc_fflags || r.vxsat !== acc_vxsat) begin
        fail_k("token_flags", $sformatf(
               "token of word %0d (last %b): fflags %b vxsat %b, the responses it covers %b %b",
               r.word,
               r.last,
               r.fflags,
               r.vxsat,
               acc_fflags,
               acc_vxsat
               ));
      end
      acc_fflags = '0;
      acc_vxsat  = 1'b0;
    end
    monitor();
    if (take) begin
      n_res_tok++;
      if (res_first == 0) res_first = cyc;
      res_last = cyc;
      // the writeback returns a credit 2 cycles after the token's push
      dly = (mode == "random") ? $urandom_range(1, 4) : ((mode == "throughput") ? 2 : 1);
      credit_due.push_back(cyc + dly);
    end
    vif.res_credit = credit_due.size() > 0 && credit_due[0] <= cyc;
    if (vif.res_credit) void'(credit_due.pop_front());
    drive_reads();
    vif.v0 = v0_copy();
    // ARITH2 i_fu_ready (a register of the scalar port) and lane 0's scalar slots
    sc.check(cyc);
    if (ch == 2) begin
      bit prev;
      prev = cif.a2_ready;
      cif.a2_ready = $urandom_range(99) < p_rdy;
      if (!cif.a2_ready) n_rdy_low++;
      sc.drive(cyc, prev || !use_scalar, use_scalar && p_iss != 0);
    end else begin
      sc.drive(cyc, 1'b1, use_scalar && p_iss != 0);
    end
    if (p_reseed != 0 && $urandom_range(99) < p_reseed) reseed();
    offer_insn();
    #4;
    accept_insn();
    cl_answer_hazard();
    grant_reads();
    for (int unsigned q = 0; q < 3; q++) begin
      if (vif.rgnt[q]) begin
        cl_insn g = as_cl(find(vif.rreq[q].sb_id));
        if (g != null) csb.read_progress(g, int'(q), int'(vif.rreq[q].word));
      end
    end
    // the token is written at the end of the cycle
    if (take) take_token(r);
    vrd.after_write(vrf);
    retire_done();
    rdy_prev = (ch == 1) ? (cif.a1_ready === 1'b1) : cif.a2_ready;
  endtask

  // Latency of a NORM instruction with a fixed-latency unit issued into an idle channel.
  function void check_latency(seq_insn i);
    int exp;
    if (i.exp_word.size() == 0) return;
    if (ch == 1 && i.dec.op >= 7'(pip_pkg::MUL_DIV)) return;
    if (i.dec.vd_mask || int'(i.dec.eew_vs2) > int'(i.dec.eew_vd) && i.dec.vs2_rd) return;
    n_lat++;
    if (i.cyc_hz - i.cyc_issue != 2) begin
      fail($sformatf(
           "first hazard check %0d cycles after issue of %s, expected 2",
           i.cyc_hz - i.cyc_issue,
           as_cl(
               i
           ).describe()
           ));
    end
    exp = int'(lat_fu) + 3 + (i.vec_read ? int'(LAT) : 0);
    if (int'(i.cyc_res - i.cyc_hz) != exp) begin
      fail($sformatf(
           "first token %0d cycles after the hazard check of %s, expected %0d",
           i.cyc_res - i.cyc_hz,
           as_cl(
               i
           ).describe(),
           exp
           ));
    end
  endfunction

  task reset();
    vif.rst_n = 1'b0;
    vif.iss_valid = 1'b0;
    vif.hz_ok = 1'b0;
    vif.res_credit = 1'b0;
    foreach (vif.rgnt[q]) begin
      vif.rgnt[q] = 1'b0;
      vif.rrsp[q] = '0;
    end
    vif.v0 = '0;
    vrd.clear();
    if (vif_idle != null) begin
      vif_idle.rst_n = 1'b0;
      vif_idle.iss_valid = 1'b0;
      vif_idle.hz_ok = 1'b0;
      vif_idle.res_credit = 1'b0;
      foreach (vif_idle.rgnt[q]) begin
        vif_idle.rgnt[q] = 1'b0;
        vif_idle.rrsp[q] = '0;
      end
      vif_idle.v0  = '0;
      vif_idle.iss = '0;
    end
    if (ch == 2) cif.a2_ready = 1'b1;
    sc.idle();
    repeat (3) @(posedge vif.clk);
    #1;
    vif.rst_n = 1'b1;
    if (vif_idle != null) vif_idle.rst_n = 1'b1;
  endtask

  task run(int unsigned n);
    if (!seq_vrf_rd#(3)::latency_known())
      fail($sformatf("VRF_RD_LAT %0d: the bench knows 2 and 3", pip_pkg::VRF_RD_LAT));
    reset();
    init_state();
    if (mode != "random") begin
      p_iss = 100;
      p_ok  = 100;
      p_gnt = 100;
    end
    rdy_prev = 1'b1;
    while (n_insn < n) begin
      if (mode == "random" && cyc % 300 == 0) begin
        p_iss = $urandom_range(20, 100);
        p_ok = $urandom_range(30, 100);
        p_gnt = $urandom_range(30, 100);
        p_rdy = ($urandom_range(2) == 0) ? 100 : $urandom_range(50, 100);
        p_reseed = $urandom_range(0, 20);
        sc.p_hold = $urandom_range(0, 25);
      end
      step();
      if (cyc > 3000 * n + 20000) begin
        fail("time-out: instructions do not complete");
        break;
      end
    end
    p_iss = 0;
    p_ok = 100;
    p_gnt = 100;
    p_rdy = 100;
    p_reseed = 0;
    for (int unsigned c = 0; c < 50000 && (inflight.size() > 0 || offer != null || sc.busy()); c++)
      step();
    repeat (10) step();
    // quiet inputs while the other channel of a +ch=3 run goes on
    vif.iss_valid = 1'b0;
    vif.hz_ok = 1'b0;
    vif.res_credit = 1'b0;
    foreach (vif.rgnt[q]) vif.rgnt[q] = 1'b0;
    if (inflight.size() != 0 || offer != null)
      fail($sformatf("%0d instructions never completed", inflight.size()));
    if (vif.idle !== 1'b1) fail("o_idle low after all instructions completed");
    if (vif_idle != null && vif_idle.idle !== 1'b1) fail("the idle channel's o_idle is low");
    if (fu_out.size() != 0)
      fail($sformatf("%0d micro-ops without a functional-unit response", fu_out.size()));
    if (sc.busy()) fail("scalar requests without a result");
    if (mode == "throughput") check_throughput();
    report();
  endtask

  function void check_throughput();
    if (hz_last - hz_first + 1 != n_uops) begin
      fail($sformatf(
           "%0d micro-ops took %0d cycles in the hazard stage", n_uops, hz_last - hz_first + 1));
    end
    if (n_fu_req != n_uops || fu_last - fu_first + 1 != n_uops) begin
      fail($sformatf(
           "%0d micro-ops: %0d on the functional-unit bus in %0d cycles",
           n_uops,
           n_fu_req,
           fu_last - fu_first + 1
           ));
    end
    if (n_res_tok != n_uops || res_last - res_first + 1 != n_uops) begin
      fail($sformatf(
           "%0d micro-ops: %0d tokens in %0d cycles", n_uops, n_res_tok, res_last - res_first + 1));
    end
  endfunction

  function void say(string what);
    $display("seq_cluster ARITH%0d %s: %s", ch, mode, what);
  endfunction

  function void report();
    int unsigned n_op;
    int unsigned n_ops_all;
    n_op = 0;
    n_ops_all = (ch == 1) ? 23 : 56;
    for (int unsigned o = 0; o < n_ops_all; o++) begin
      bit seen;
      seen = 0;
      for (int s = 0; s < 4; s++) seen |= cov_op_sew.exists(int'(o) * 4 + s);
      if (seen) n_op++;
      else if (mode == "random") begin
        fail($sformatf("%s never generated", op_str(7'(o))));
      end
    end
    if (mode == "random") begin
      // LMUL 1/8 holds no FP element (SEW 8 only), so ARITH2 has six LMUL values
      if (cov_lmul.num() != ((ch == 1) ? 7 : 6) || cov_pol.num() != 4 || n_empty == 0 ||
          n_masked == 0 || n_vstart == 0) begin
        fail($sformatf(
             "coverage: %0d LMUL values, %0d policies, %0d empty, %0d masked, %0d vstart",
             cov_lmul.num(),
             cov_pol.num(),
             n_empty,
             n_masked,
             n_vstart
             ));
      end
      for (int b = 0; b < 5; b++) begin
        if (cov_fflag[b] == 0) fail($sformatf("coverage: fflags bit %0d never raised", b));
      end
      for (int m = 0; m < 5; m++) begin
        if (cov_frm[m] == 0) fail($sformatf("coverage: frm %0d never used", m));
      end
      if (n_unboxed == 0) fail("coverage: no FP32 scalar that is not NaN-boxed");
      if (ch == 1) begin
        if (n_a1_checked == 0) fail("no ARITH1 lane response checked against the model");
        if (n_vxsat == 0 || n_vxsat < n_forced_sat) begin
          fail($sformatf(
               "coverage: %0d instructions set vxsat, %0d forced saturating vsmul",
               n_vxsat,
               n_forced_sat
               ));
        end
        for (int m = 0; m < 4; m++) begin
          if (cov_vxrm_smul[m] == 0) fail($sformatf("coverage: vsmul never with vxrm %0d", m));
        end
      end
      if (ch == 1 && (n_iter == 0 || n_div_mul == 0 || iter_lat_min >= iter_lat_max)) begin
        fail($sformatf(
             "coverage: %0d iterative micro-ops, latency %0d..%0d, %0d multiply after divide",
             n_iter,
             iter_lat_min,
             iter_lat_max,
             n_div_mul
             ));
      end
      if (cgen.n_combo != 0 && cgen.n_combo_legal == 0) fail("sweep: no legal combination");
      if (use_scalar && sc.n_rsp == 0) fail("coverage: no scalar slot");
    end
    if (mode == "latency" && n_lat == 0) fail("latency: no instruction checked");
    errors += sc.errors;
    if (sc.errors != 0) n_err_kind["scalar"] = sc.errors;
    foreach (n_err_kind[k]) say($sformatf("%0d errors of kind %s", n_err_kind[k], k));
    say($sformatf(
        "%0d cycles, %0d instructions (%0d tries), %0d tokens, %0d words checked",
        cyc,
        n_insn,
        cgen.n_tries,
        n_tokens,
        n_words
        ));
    say($sformatf(
        "sweep: %0d combinations, %0d legal, %0d illegal",
        cgen.n_combo,
        cgen.n_combo_legal,
        cgen.n_combo_illegal
        ));
    say($sformatf(
        "%0d ops, %0d (op, SEW) pairs, %0d (op, SEW, LMUL) triples, %0d LMUL values",
        n_op,
        cov_op_sew.num(),
        cgen.cov_triple.num(),
        cov_lmul.num()
        ));
    say($sformatf("%0d empty, %0d masked, %0d with vstart > 0", n_empty, n_masked, n_vstart));
    say($sformatf(
        "fflags NV %0d DZ %0d OF %0d UF %0d NX %0d (%0d instructions with flags)",
        cov_fflag[4],
        cov_fflag[3],
        cov_fflag[2],
        cov_fflag[1],
        cov_fflag[0],
        n_flag_insn
        ));
    say($sformatf(
        "%0d FP32 scalars not NaN-boxed, %0d instructions set vxsat (%0d forced)",
        n_unboxed,
        n_vxsat,
        n_forced_sat
        ));
    say($sformatf(
        "vsmul with vxrm 0..3: %0d %0d %0d %0d",
        cov_vxrm_smul[0],
        cov_vxrm_smul[1],
        cov_vxrm_smul[2],
        cov_vxrm_smul[3]
        ));
    say($sformatf(
        "%0d micro-ops on the FU bus, %0d iterative (latency %0d..%0d)",
        n_fu_req,
        n_iter,
        (n_iter > 0) ? iter_lat_min : 0,
        iter_lat_max
        ));
    say($sformatf("%0d multiply instructions right after an iterative one", n_div_mul));
    say($sformatf(
        "%0d hazard stalls, %0d cycles with i_fu_ready low, %0d reseeds",
        n_hz_stall,
        n_rdy_low,
        n_reseed
        ));
    say($sformatf(
        "scalar: %0d multiplier holds, %0d slots, %0d divider requests, %0d results",
        n_hold,
        sc.n_slot,
        sc.n_sd,
        sc.n_rsp
        ));
    say($sformatf(
        "%0d lane responses checked against the model's element functions, %0d wrong",
        n_fu_checked + n_a1_checked,
        n_fu_bad
        ));
    say($sformatf("hazard model: %0d requests held by a WAR hazard alone", csb.n_war));
    say($sformatf("%0d lane-cycles without a response carry fflags or vxsat bits", n_idle_flags));
    say($sformatf(
        "%0d latencies checked; %0d stream micro-ops in %0d hazard cycles",
        n_lat,
        n_uops,
        (n_uops > 0) ? hz_last - hz_first + 1 : 0
        ));
    say($sformatf("%0d errors", errors));
  endfunction
endclass
