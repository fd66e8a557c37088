// lsu_vrf: the VRF read ports seen by pip_lsu and the flop copy of v0 (architecture "Vector
// register file"). A pending request is granted at random in its cycle (at the falling
// edge); the data of a grant in cycle t is valid in cycle t+VRF_RD_LAT (random data
// otherwise). Contents come from the bench's register file (ctx.vrf), which the writeback
// model updates. Checks: a request is held unchanged until granted; store data reads
// (port 0) are role vs3, in body order and after their hazard check passed; old-destination
// reads (port 1) are of a load's body word after its hazard check; the index port (2) stays
// idle in this release.
class lsu_vrf;
  typedef struct {
    longint unsigned  due;
    pip_pkg::pip_eg_t data;
  } rsp_t;

  lsu_ctx                 ctx;
  rsp_t                   rsp    [3] [$];
  bit                     p_valid[3];
  bit                     p_gnt  [3];
  pip_pkg::pip_vrf_rreq_t p_req  [3];
  int unsigned            n_gnt  [3];

  function new(lsu_ctx c);
    ctx = c;
  endfunction

  function void reset();
    for (int p = 0; p < 3; p++) begin
      rsp[p].delete();
      p_valid[p] = 0;
      ctx.vif.rgnt[p] = 1'b0;
      ctx.vif.rrsp[p] <= '0;
    end
  endfunction

  function void answer();
    for (int p = 0; p < 3; p++) begin
      ctx.vif.rgnt[p] = ctx.vif.rreq[p].valid && host_rand_seq::chance(ctx.cfg.rgnt_pct);
    end
  endfunction

  function pip_pkg::pip_eg_t word(int unsigned w);
    pip_pkg::pip_eg_t d;
    for (int l = 0; l < pip_pkg::NLANES; l++) d[l] = ctx.vrf[w][l];
    return d;
  endfunction

  function void sample ();
    for (int p = 0; p < 3; p++) begin
      pip_pkg::pip_vrf_rreq_t r = ctx.vif.rreq[p];
      if (p_valid[p] && !p_gnt[p] && (!r.valid || r != p_req[p])) begin
        tb_log::error($sformatf("lsu: VRF read request %0d withdrawn or changed before grant", p));
      end
      p_valid[p] = r.valid;
      p_gnt[p]   = ctx.vif.rgnt[p];
      p_req[p]   = r;
      if (!r.valid) continue;
      if (p == 2) begin
        tb_log::error("lsu: index read port used (no indexed access in this release)");
        continue;
      end
      if (ctx.vif.rgnt[p]) begin
        rsp_t x;
        check_grant(p, r);
        x.due  = ctx.cyc + longint'(pip_pkg::VRF_RD_LAT);
        x.data = word(int'(r.word));
        rsp[p].push_back(x);
        n_gnt[p]++;
      end
    end
  endfunction

  local function void check_grant(int p, pip_pkg::pip_vrf_rreq_t r);
    lsu_ent i = ctx.by_sb[r.sb_id];
    int unsigned w = int'(r.word);
    if (i == null || !i.issued) begin
      tb_log::error($sformatf(
                    "lsu: VRF read %0d of scoreboard id %0d without an issued %s",
                    p,
                    r.sb_id,
                    "memory instruction"
                    ));
      return;
    end
    if (r.role != pip_pkg::ROLE_VS3)
      tb_log::error($sformatf("lsu: VRF read %0d role %0d", p, r.role));
    if (p == 0) begin
      if (!i.store || !i.rd_valid || w != i.rd_ptr || w > i.rd_hi) begin
        tb_log::error($sformatf(
                      "lsu: store data read of %s word %0d, expected word %0d (%0d..%0d)",
                      i.name(),
                      w,
                      i.rd_ptr,
                      i.rd_lo,
                      i.rd_hi
                      ));
      end else if (!i.hz_pass.exists(w)) begin
        tb_log::error($sformatf(
                      "lsu: store data read of %s word %0d before its hazard check", i.name(), w));
      end
      i.rd_ptr = w + 1;
    end else begin
      if (i.store || !i.wr_valid || w < i.wr_lo || w > i.wr_hi) begin
        tb_log::error($sformatf(
                      "lsu: old-destination read of %s word %0d outside %0d..%0d",
                      i.name(),
                      w,
                      i.wr_lo,
                      i.wr_hi
                      ));
      end else if (!i.hz_pass.exists(w)) begin
        tb_log::error(
            $sformatf(
            "lsu: old-destination read of %s word %0d before its %s", i.name(), w, "hazard check"));
      end
    end
  endfunction

  function void drive();
    for (int p = 0; p < 3; p++) begin
      pip_pkg::pip_vrf_rrsp_t o;
      o.valid = 1'b0;
      for (int l = 0; l < pip_pkg::NLANES; l++) o.data[l] = {$urandom, $urandom};
      if (rsp[p].size() != 0 && rsp[p][0].due == ctx.cyc + 1) begin
        o.valid = 1'b1;
        o.data  = rsp[p][0].data;
        void'(rsp[p].pop_front());
      end
      ctx.vif.rrsp[p] <= o;
    end
    ctx.vif.v0 <= ctx.v0();
  endfunction
endclass : lsu_vrf
