// valu_test: drives pip_valu_lane with micro-ops of every pip_pkg::pip_valu_op_e at every legal
// micro-op element width (sew 0..3; widening, narrowing and extension from their narrow
// width up), every operand shape (a_ext, b_ext), random and corner operands, random ebit,
// eact, ebase and all four vxrm modes, back to back and with random idle cycles. Every
// response is compared with valu_ref (the reference model) in the cycle the specification
// gives: request in cycle t, o_rsp.valid in cycle t+2 and in no other cycle.

class valu_test;

  virtual valu_if vif;
  valu_ref        ref_m;
  valu_item       pending                                       [$];
  int unsigned    errors;
  int unsigned    n_checked;
  int unsigned    n_cycle;
  int unsigned    n_cov[int];  // checked items per op * 4 + sew

  function new(virtual valu_if inst_vif);
    vif   = inst_vif;
    ref_m = new();
  endfunction

  function void fail(string what);
    errors++;
    if (errors <= 20) $display("%0t valu: %s", $time, what);
  endfunction

  function logic [63:0] operand(int w);
    logic [63:0] v;
    v = {$urandom(), $urandom()};
    case ($urandom_range(
        9
    ))
      0: v = '0;
      1: v = '1;
      // per element: corner values of width w
      2, 3, 4: begin
        for (int e = 0; e < 64 / w; e++) begin
          logic [63:0] c;
          case ($urandom_range(
              6
          ))
            0: c = 0;
            1: c = 1;
            2: c = (64'(1) << (w - 1));  // most negative
            3: c = (64'(1) << (w - 1)) - 1;  // most positive
            4: c = '1;
            5: c = 64'($urandom_range(w + 2));  // small shift amounts
            default: c = {$urandom(), $urandom()};
          endcase
          v[e*w+:8] = c[7:0];
          if (w > 8) v[e*w+8+:8] = c[15:8];
          if (w > 16) v[e*w+16+:16] = c[31:16];
          if (w > 32) v[e*w+32+:32] = c[63:32];
        end
      end
      default: ;
    endcase
    return v;
  endfunction

  // Legal micro-op element widths and operand shapes of an op.
  function bit legal(pip_pkg::pip_valu_op_e op, int sew, int a_ext, int b_ext);
    case (op)
      pip_pkg::VALU_WADDU, pip_pkg::VALU_WADD, pip_pkg::VALU_WSUBU, pip_pkg::VALU_WSUB:
      return sew >= 1 && a_ext <= 1 && b_ext == 1;
      pip_pkg::VALU_ZEXT, pip_pkg::VALU_SEXT:
      return sew >= 1 && a_ext >= 1 && a_ext <= sew && b_ext == 0;
      pip_pkg::VALU_NSRL, pip_pkg::VALU_NSRA, pip_pkg::VALU_NCLIPU, pip_pkg::VALU_NCLIP:
      return sew >= 1 && a_ext == 0 && b_ext == 1;
      default: return a_ext == 0 && b_ext == 0;
    endcase
  endfunction

  function valu_item make(pip_pkg::pip_valu_op_e op, int sew, int a_ext, int b_ext);
    valu_item it;
    int       n;
    it = new();
    n = 8 >> sew;
    it.req = '0;
    it.req.valid = 1'b1;
    it.req.op = 7'(op);
    it.req.sew = 2'(sew);
    it.req.a_ext = 2'(a_ext);
    it.req.b_ext = 1'(b_ext);
    it.req.a = operand((8 << sew) >> a_ext);
    it.req.b = operand((b_ext != 0) ? (4 << sew) : (8 << sew));
    it.req.c = {$urandom(), $urandom()};
    it.req.ebit = 8'($urandom()) & pip_valu_pkg::f_slots(2'(sew));
    it.req.eact = ($urandom_range(3) == 0) ? 8'($urandom()) : 8'hFF;
    it.req.eact &= pip_valu_pkg::f_slots(2'(sew));
    it.req.ebase = pip_pkg::pip_vl_t'(n * $urandom_range((int'(pip_cfg_pkg::VLEN) >> sew) / n - 1));
    it.req.vxrm = 2'($urandom());
    it.req.frm = 3'($urandom());
    if (op == pip_pkg::VALU_MV_SX) begin
      // vmv.s.x: the scalar replicated at SEW
      for (int e = 1; e < n; e++) begin
        for (int bi = 0; bi < (8 << sew); bi++) it.req.b[e*(8<<sew)+bi] = it.req.b[bi];
      end
    end
    if (!ref_m.predict(it)) fail($sformatf("model refused %s", it.describe()));
    return it;
  endfunction

  // One clock: check the response of the request driven two cycles ago, drive the next.
  task cycle(valu_item it);
    @(posedge vif.clk);
    n_cycle++;
    #1;
    check_rsp();
    if (it != null) begin
      it.cycle = n_cycle;
      vif.req  = it.req;
      pending.push_back(it);
    end else begin
      vif.req       = 'x;
      vif.req.valid = 1'b0;
    end
  endtask

  function void check_rsp();
    valu_item it;
    pip_valu_pkg::pip_fu_rsp_t r;
    r = vif.rsp;
    if ($isunknown(r.valid)) begin
      fail("o_rsp.valid unknown");
      return;
    end
    if (pending.size() > 0 && pending[0].cycle + 2 == n_cycle) begin
      it = pending.pop_front();
      if (!r.valid) begin
        fail($sformatf("no response in cycle t+2 to %s", it.describe()));
        return;
      end
      n_checked++;
      n_cov[int'(it.req.op)*4+int'(it.req.sew)]++;
      if ((it.chk_data && r.data !== it.exp.data) || r.ebit !== it.exp.ebit ||
          r.vxsat !== it.exp.vxsat || r.fflags !== 5'd0) begin
        fail($sformatf(
             "%s: data %h ebit %b vxsat %b fflags %b, expected %h %b %b 0",
             it.describe(),
             r.data,
             r.ebit,
             r.vxsat,
             r.fflags,
             it.chk_data ? it.exp.data : 64'hx,
             it.exp.ebit,
             it.exp.vxsat
             ));
      end
    end else if (r.valid) begin
      fail("o_rsp.valid without a request two cycles earlier");
    end
  endfunction

  task reset();
    vif.rst_n     = 1'b0;
    vif.req       = 'x;
    vif.req.valid = 1'b0;
    repeat (3) @(posedge vif.clk);
    #1;
    vif.rst_n = 1'b1;
  endtask

  // Every legal (op, sew, a_ext, b_ext) gets `per_shape` items, in a random order mixed with
  // idle cycles; then `rand_items` random items of random shapes back to back.
  task run(int unsigned per_shape, int unsigned rand_items);
    valu_item items[$];
    pip_pkg::pip_valu_op_e op;
    reset();
    op = op.first();
    forever begin
      for (int sew = 0; sew < 4; sew++) begin
        for (int a_ext = 0; a_ext < 4; a_ext++) begin
          for (int b_ext = 0; b_ext < 2; b_ext++) begin
            if (!legal(op, sew, a_ext, b_ext)) continue;
            for (int unsigned i = 0; i < per_shape; i++)
            items.push_back(make(op, sew, a_ext, b_ext));
          end
        end
      end
      if (op == op.last()) break;
      op = op.next();
    end
    items.shuffle();
    foreach (items[i]) begin
      if ($urandom_range(7) == 0) cycle(null);
      cycle(items[i]);
    end
    for (int unsigned i = 0; i < rand_items; i++) begin
      int sew;
      int a_ext;
      int b_ext;
      do begin
        op    = pip_pkg::pip_valu_op_e'($urandom_range(int'(pip_pkg::VALU_MV_NR)));
        sew   = $urandom_range(3);
        a_ext = $urandom_range(3);
        b_ext = $urandom_range(1);
      end while (!legal(
          op, sew, a_ext, b_ext
      ));
      cycle(make(op, sew, a_ext, b_ext));
    end
    repeat (4) cycle(null);
    if (pending.size() != 0) fail($sformatf("%0d requests without response", pending.size()));
    // Coverage: every op at every legal sew
    op = op.first();
    forever begin
      for (int sew = 0; sew < 4; sew++) begin
        bit any;
        any = 0;
        for (int a_ext = 0; a_ext < 4; a_ext++)
        for (int b_ext = 0; b_ext < 2; b_ext++) any |= legal(op, sew, a_ext, b_ext);
        if (any && !n_cov.exists(int'(op) * 4 + sew))
          fail($sformatf("%s sew %0d not covered", op.name(), sew));
      end
      if (op == op.last()) break;
      op = op.next();
    end
    $display("valu: %0d micro-ops checked, %0d model probes, %0d errors", n_checked,
             ref_m.n_probes, errors);
  endtask
endclass
