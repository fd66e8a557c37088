// host_sreq_monitor: checker of the scalar arithmetic port (Host interface, "Scalar arithmetic
// port"). It samples the port once per cycle, right after the rising edge that ends it:
// - at each request handshake it records the request under its id (an id already
//   outstanding is an error of the host side) with the expected result and exception flags
//   of the reference model (pip_model_scalar_pkg, RISC-V "F", "D" and "M" rules);
// - each response must carry the id of an outstanding request (responses may come in any
//   order, one per request); its result and fflags must equal the model's, so no flag of a
//   vector instruction can reach it; the request is then retired;
// - a request of a pipelined unit (FMA, FP miscellaneous, multiplier) must be answered at
//   most sreq_lat_max cycles after its handshake (shared cluster specification, "Scalar
//   port": input register, at most one wait for a vector slot, the unit's 5-cycle slot, the
//   output register; 9 cycles), whatever the vector load;
// - a divide or square root must be answered within the bound of check_div_bound (the
//   divider's latency for its operand width behind the vector element in progress, from its
//   handshake or the previous divide's response, plus the port's registers and the
//   pipelined-unit responses that go first);
// - a request outstanding for more than sreq_timeout cycles is an error;
// - after a reset no response may come for a request made before it.
// It keeps the latency (response cycle minus handshake cycle) of every answered request for
// the benchmarks, and covers operation, format, rounding mode and each exception flag of the
// answered requests (Verilator --coverage-user, plain crosses).
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class host_sreq_monitor;
  typedef struct {
    host_sreq_item it;
    logic [63:0] exp;
    logic [4:0] fl;
    longint unsigned hs_cyc;
    bit late;  // timeout already reported
  } rec_t;

  typedef struct {
    pip_pkg::pip_sop_e op;
    bit fmt_d;
    bit pipelined;
    longint unsigned hs_cyc;
    int unsigned lat;
  } lat_t;

  virtual tb_host_if vif;
  virtual tb_clk_if cvif;
  env_cfg cfg;
  rec_t outst[int];  // by id
  lat_t lats[$];  // answered requests
  bit in_reset = 1;

  // Coverage of answered requests
  int unsigned cv_op;
  bit cv_fmt_d;
  int unsigned cv_rm;
  bit [4:0] cv_fl;
  covergroup cg_sreq;
    cp_op: coverpoint cv_op {bins op[] = {[0 : 28]};}
    cp_fmt: coverpoint cv_fmt_d;
    cp_rm: coverpoint cv_rm {bins rm[] = {[0 : 4]};}
    cp_nv: coverpoint cv_fl[4];
    cp_dz: coverpoint cv_fl[3];
    cp_of: coverpoint cv_fl[2];
    cp_uf: coverpoint cv_fl[1];
    cp_nx: coverpoint cv_fl[0];
    x_op_fmt: cross cp_op, cp_fmt;
    x_op_rm: cross cp_op, cp_rm;
  endgroup

  // Counters
  int unsigned n_req;
  int unsigned n_rsp;
  int unsigned n_fflags;  // responses with a flag raised
  int unsigned max_lat_pipe;  // largest latency of a pipelined-unit operation
  int unsigned max_lat_div;  // largest latency of a divide or square root
  // Divide and square-root bound (check_div_bound)
  localparam int unsigned DIV_VEC_DIGITS = 32;  // the longest vector element (integer SEW 64)
  longint unsigned last_div_rsp;  // cycle of the last divide or square-root response
  longint unsigned pipe_rsp_cyc[$];  // cycles of recent pipelined-unit responses
  int unsigned n_div_checked;
  bit fp_rsp_now;  // an FP operation was answered in the sampled cycle
  int unsigned max_div_service;  // largest response cycle minus start

  function new(virtual tb_host_if v, virtual tb_clk_if c, env_cfg cf);
    vif = v;
    cvif = c;
    cfg = cf;
    cg_sreq = new();
  endfunction

  function int unsigned outstanding();
    return outst.size();
  endfunction

  function void sample (longint unsigned cyc);
    int id;
    fp_rsp_now = 0;
    if (!cvif.rst_n) begin
      // The host forgets its requests; the VPU clears them.
      in_reset = 1;
      outst.delete();
      pipe_rsp_cyc.delete();
      last_div_rsp = 0;
      return;
    end
    in_reset = 0;
    if ($isunknown(vif.sreq_ready) || $isunknown(vif.srsp_valid)) begin
      tb_log::error("scalar port: o_sreq_ready or o_srsp_valid unknown");
      return;
    end
    if (vif.srsp_valid) check_rsp(cyc);
    if (vif.sreq_valid && vif.sreq_ready) begin
      rec_t r;
      host_sreq_item it = new();
      it.req = vif.sreq;
      it.n = n_req;
      id = int'(vif.sreq.id);
      if (outst.exists(id)) begin
        tb_log::error($sformatf(
                      "scalar port: request %s accepted while id %0d is outstanding (%s)",
                      it.sprint(),
                      id,
                      outst[id].it.sprint()
                      ));
      end
      r.it = it;
      r.hs_cyc = cyc;
      r.late = 0;
      if (!pip_model_scalar_pkg::pip_model_scalar_req(it.req, r.exp, r.fl)) begin
        tb_log::error($sformatf("scalar port: the model does not know %s", it.sprint()));
      end
      outst[id] = r;
      n_req++;
    end
    if (outst.first(id) != 0) begin
      do begin
        if (!outst[id].late && cyc - outst[id].hs_cyc > longint'(cfg.sreq_timeout)) begin
          tb_log::error($sformatf(
                        "scalar port: no response to %s %0d cycles after its handshake",
                        outst[id].it.sprint(),
                        cyc - outst[id].hs_cyc
                        ));
          outst[id].late = 1;
        end
      end while (outst.next(
          id
      ) != 0);
    end
  endfunction

  local function void check_rsp(longint unsigned cyc);
    int   id = int'(vif.srsp.id);
    rec_t r;
    lat_t l;
    if (!outst.exists(id)) begin
      tb_log::error($sformatf(
                    "scalar port: response with id %0d (result %h fflags %b), %s",
                    id,
                    vif.srsp.result,
                    vif.srsp.fflags,
                    "and no request of that id outstanding"
                    ));
      return;
    end
    r = outst[id];
    outst.delete(id);
    n_rsp++;
    if (vif.srsp.fflags != 0) n_fflags++;
    if (vif.srsp.result !== r.exp || vif.srsp.fflags !== r.fl) begin
      tb_log::error($sformatf(
                    "scalar port: response to %s: result %h fflags %b, model %h %b",
                    r.it.sprint(),
                    vif.srsp.result,
                    vif.srsp.fflags,
                    r.exp,
                    r.fl
                    ));
    end
    fp_rsp_now = !(r.it.req.op inside {pip_pkg::SOP_MUL, pip_pkg::SOP_MULH, pip_pkg::SOP_MULHSU,
                                       pip_pkg::SOP_MULHU, pip_pkg::SOP_DIV, pip_pkg::SOP_DIVU,
                                       pip_pkg::SOP_REM, pip_pkg::SOP_REMU});
    l.op = r.it.req.op;
    l.fmt_d = r.it.req.fmt_d;
    l.pipelined = r.it.pipelined();
    l.hs_cyc = r.hs_cyc;
    l.lat = int'(cyc - r.hs_cyc);
    if (l.pipelined && l.lat > max_lat_pipe) max_lat_pipe = l.lat;
    if (l.pipelined && cfg.sreq_lat_max != 0 && l.lat > int'(cfg.sreq_lat_max)) begin
      tb_log::error($sformatf(
                    "scalar port: response to %s %0d cycles after its handshake (at most %0d)",
                    r.it.sprint(),
                    l.lat,
                    cfg.sreq_lat_max
                    ));
    end
    if (!l.pipelined && l.lat > max_lat_div) max_lat_div = l.lat;
    if (!l.pipelined) check_div_bound(r, cyc);
    if (l.pipelined) begin
      pipe_rsp_cyc.push_back(cyc);
      if (pipe_rsp_cyc.size() > 256) void'(pipe_rsp_cyc.pop_front());
    end
    lats.push_back(l);
    cv_op = int'(r.it.req.op);
    cv_fmt_d = r.it.req.fmt_d;
    cv_rm = int'(r.it.req.rm);
    cv_fl = vif.srsp.fflags;
    cg_sreq.sample();
    tb_log::debug($sformatf("scalar response to %s after %0d cycles", r.it.sprint(), l.lat));
  endfunction

  // Digits of a scalar divide or square root at most (divider specification, "Iteration counts
  // and cycles"): integer 64-bit 32, 32-bit (W forms) 16; FP32 13; FP64 divide 28, square root 27.
  function int unsigned div_digits(pip_pkg::pip_sreq_t q);
    case (q.op)
      pip_pkg::SOP_FDIV: return q.fmt_d ? 28 : 13;
      pip_pkg::SOP_FSQRT: return q.fmt_d ? 27 : 13;
      default: return q.word ? 16 : 32;
    endcase
  endfunction

  // Bound of a divide or square root on the scalar port, from the shared cluster specification
  // ("Scalar port": input register, lane 0's divider scalar port, the divider's result taken
  // in a cycle without a pipelined result, output register) and the divider specification
  // ("Scalar interleaving": from the divider's request handshake in cycle a, the result at the
  // latest in a + 7 + d_s + max(d_v, 2), behind the vector element in progress of d_v <= 32
  // digits). The request waits for the divider's scalar side while an older scalar divide is
  // answered, so the count starts at its handshake or at the previous divide's response,
  // whichever is later: response <= start + 1 + 7 + d_s + max(d_v, 2) + 1 + k, where k is the
  // number of pipelined-unit responses since start (each can take the output register first).
  local function void check_div_bound(rec_t r, longint unsigned cyc);
    longint unsigned start = (r.hs_cyc > last_div_rsp) ? r.hs_cyc : last_div_rsp;
    int unsigned k = 0;
    longint unsigned bound;
    foreach (pipe_rsp_cyc[i]) if (pipe_rsp_cyc[i] > start) k++;
    bound = start + 9 + longint'(div_digits(r.it.req)) + longint'(DIV_VEC_DIGITS) + longint'(k);
    n_div_checked++;
    if (longint'(cyc) - longint'(start) > longint'(max_div_service))
      max_div_service = int'(cyc - start);
    if (cyc > bound) begin
      tb_log::error($sformatf(
                    {
                      "scalar port: response to %s in cycle %0d, bound %0d (start %0d, %0d ",
                      "pipelined responses since)"
                    },
                    r.it.sprint(),
                    cyc,
                    bound,
                    start,
                    k
                    ));
    end
    last_div_rsp = cyc;
  endfunction

  // End of test: every accepted request has been answered.
  function void final_check();
    int id;
    if (outst.first(id) != 0) begin
      tb_log::error($sformatf(
                    "scalar port: end of test with %0d requests unanswered, first %s",
                    outst.size(),
                    outst[id].it.sprint()
                    ));
    end
    tb_log::info($sformatf(
                 {
                   "scalar port: %0d requests, %0d responses (%0d with flags), largest latency ",
                   "%0d cycles (pipelined units) and %0d (divider); %0d divides and square ",
                   "roots checked against their bound, largest time from start to response %0d"
                 },
                 n_req,
                 n_rsp,
                 n_fflags,
                 max_lat_pipe,
                 max_lat_div,
                 n_div_checked,
                 max_div_service
                 ));
  endfunction
endclass : host_sreq_monitor
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
