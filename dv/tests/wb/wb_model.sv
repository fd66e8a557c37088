// wb_model: cycle model of pip_wb written from doc/units/wb.rst: one resq_depth(s) queue per
// source (a token pushed in cycle t is a head from t+1), channel c takes the head with
// word[1:0] == c of the smallest age (sb_id - head mod SB_DEPTH, ties to the lower source),
// granted heads are written in the next cycle (o_vrf_wr, o_wprog, o_res_credit), the
// retirement table takes each written token's flags at the end of its write cycle, the head
// entry retires when allocated and done, and its completion follows one cycle later.
class wb_model;
  localparam int unsigned NRES = pip_pkg::NRES;
  localparam int unsigned NWCH = pip_pkg::NWCH;
  localparam int unsigned SBD = pip_cfg_pkg::SB_DEPTH;

  typedef struct {
    bit                alloc;
    bit                done;
    pip_pkg::pip_tag_t tag;
    bit                partial;
    bit                xres_flag;
    logic [4:0]        fflags;
    bit                vxsat;
    logic [63:0]       xres;
  } entry_t;

  pip_pkg::pip_res_t q[NRES][$];
  int unsigned q_cyc[NRES][$];  // push cycle of each queued token
  entry_t tbl[SBD];
  pip_pkg::pip_sbid_t ptr;
  // Granted in the current cycle, written in the next one
  bit gnt_valid[NWCH];
  pip_pkg::pip_res_t gnt_tok[NWCH];
  int unsigned gnt_src[NWCH];
  // Written in the current cycle (granted in the previous one); these and the completion are
  // read by wb_test through its handle, which the linter does not follow.
  /* verilator lint_off UNUSEDSIGNAL */
  bit wr_valid[NWCH];
  pip_pkg::pip_res_t wr_tok[NWCH];
  int unsigned wr_src[NWCH];
  // Completion of the current cycle (retirement in the previous one)
  bit cpl_valid;
  pip_pkg::pip_cpl_t cpl;
  /* verilator lint_on UNUSEDSIGNAL */
  int unsigned n_waits;  // heads that lost their channel to an older head

  function new();
    clear();
  endfunction

  function void clear();
    foreach (q[s]) begin
      q[s].delete();
      q_cyc[s].delete();
    end
    foreach (tbl[e]) tbl[e] = '{default: 0};
    ptr = '0;
    foreach (gnt_valid[c]) begin
      gnt_valid[c] = 1'b0;
      wr_valid[c]  = 1'b0;
    end
    cpl_valid = 1'b0;
  endfunction

  function int unsigned age(pip_pkg::pip_sbid_t id);
    return int'(pip_pkg::pip_sbid_t'(id - ptr));
  endfunction

  // Expected retirement in the current cycle (from the table registers).
  function bit retire_now();
    return tbl[ptr].alloc && tbl[ptr].done;
  endfunction

  // Channel allocation of cycle t: heads pushed before t.
  function void allocate(int unsigned t);
    int best[NWCH];
    foreach (best[c]) best[c] = -1;
    for (int unsigned s = 0; s < NRES; s++) begin
      logic [1:0] c;
      if (q[s].size() == 0 || q_cyc[s][0] >= t) continue;
      c = q[s][0].word[1:0];
      if (best[c] < 0) best[c] = s;
      else if (age(q[s][0].sb_id) < age(q[best[c]][0].sb_id)) begin
        best[c] = s;
        n_waits++;
      end else n_waits++;
    end
    foreach (best[c]) begin
      gnt_valid[c] = best[c] >= 0;
      if (best[c] >= 0) begin
        gnt_tok[c] = q[best[c]].pop_front();
        void'(q_cyc[best[c]].pop_front());
        gnt_src[c] = best[c];
      end
    end
  endfunction

  function void push(logic [2:0] s, pip_pkg::pip_res_t tok, int unsigned t);
    q[s].push_back(tok);
    q_cyc[s].push_back(t);
  endfunction

  // End of cycle: table updates of the written tokens, retirement, allocation; the grants of
  // this cycle become the writes of the next.
  function void end_cycle(pip_pkg::pip_alloc_t al);
    bit ret;
    ret = retire_now();
    cpl_valid = ret;
    if (ret) begin
      cpl.tag        = tbl[ptr].tag;
      cpl.partial    = tbl[ptr].partial;
      cpl.fflags     = tbl[ptr].fflags;
      cpl.vxsat      = tbl[ptr].vxsat;
      cpl.xres_valid = tbl[ptr].xres_flag;
      cpl.xres       = tbl[ptr].xres_flag ? tbl[ptr].xres : '0;
    end
    foreach (wr_valid[c]) begin
      if (!wr_valid[c]) continue;
      tbl[wr_tok[c].sb_id].fflags |= wr_tok[c].fflags;
      tbl[wr_tok[c].sb_id].vxsat |= wr_tok[c].vxsat;
      if (wr_tok[c].last) begin
        tbl[wr_tok[c].sb_id].done = 1'b1;
        tbl[wr_tok[c].sb_id].xres = wr_tok[c].xres;
      end
    end
    if (ret) begin
      tbl[ptr].alloc = 1'b0;
      ptr++;
    end
    if (al.valid) begin
      tbl[al.sb_id] = '{
          alloc: 1,
          done: 0,
          tag: al.tag,
          partial: al.partial,
          xres_flag: al.xres,
          fflags: '0,
          vxsat: 0,
          xres: '0
      };
    end
    foreach (wr_valid[c]) begin
      wr_valid[c] = gnt_valid[c];
      wr_tok[c]   = gnt_tok[c];
      wr_src[c]   = gnt_src[c];
    end
  endfunction
endclass
