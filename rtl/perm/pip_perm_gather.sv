// pip_perm_gather: vrgather / vrgatherei16 datapath of the permute unit (the PERM
// specification, "Datapaths", gathers).
// Function: an IDX step decodes the indices of one destination EG (vector elements at SEW,
//   16-bit elements for vrgatherei16, or the scalar index) into, per destination byte, a valid
//   flag, the source EG and the source byte, and clears the accumulator; each SRC step of
//   source EG c moves, through a DLEN_BYTES:1 byte crossbar, every byte whose source EG is c
//   into the accumulator. Bytes of indices >= vlmax stay zero.
// Latency: decode and crossbar in D0; the pre-token is registered at the end of D0 (token on
//   o_res at D0 + 2). One step per cycle, no stall.
module pip_perm_gather
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_perm_pkg::*;
(
    // Clock and reset; scan shift opens the register bank clock gates (low when not connected)
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_scan_en = 1'b0,
    // Step in its data cycle D0, its data and v0 bits
    input  logic                    i_d0_valid,
    // Each datapath uses the step fields of its own kinds only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  pip_perm_step_t          i_d0,
    /* verilator lint_on UNUSEDSIGNAL */
    input  pip_eg_t                 i_data,
    input  logic           [DB-1:0] i_v0b,
    // Pre-token (registered)
    output pip_perm_pre_t           o_pre
);

  localparam int unsigned HALF = DB / 2;  // 16-bit indices per EG

  logic                                          go;
  logic                                          is_idx;
  logic                                          is_src;
  logic          [DLEN-1:0]                      idx_r;  // last index EG read
  logic          [DLEN-1:0]                      idx_d;  // index EG of this IDX step
  logic          [     3:0][   DB-1:0][XLEN-1:0] ix_u;  // index per slot, per SEW (vector)
  logic          [  DB-1:0][ XLEN-1:0]           ix;  // index per slot
  logic          [  DB-1:0]                      wr_slot;  // slots decoded by this IDX step
  logic          [  DB-1:0]                      sv;  // slot: index below vlmax
  logic          [  DB-1:0][  J_W-1:0]           sseg;
  logic          [  DB-1:0][DB_L2-1:0]           ssel;
  logic          [  DB-1:0]                      bv_r;  // per destination byte: valid source
  logic          [  DB-1:0][  J_W-1:0]           bseg_r;
  logic          [  DB-1:0][DB_L2-1:0]           bsel_r;
  logic          [  DB-1:0][      7:0]           src;
  logic          [  DB-1:0][      7:0]           acc_r;
  logic          [  DB-1:0][      7:0]           acc_nxt;
  logic          [     1:0]                      u;
  // The gather datapath has no mask-layout or scalar fields.
  /* verilator lint_off UNUSEDSIGNAL */
  pip_perm_pre_t                                 pre;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                          idx_seen_r;

  assign go     = i_d0_valid && (i_d0.path == PATH_GATHER);
  assign is_idx = go && (i_d0.kind == K_IDX);
  assign is_src = go && (i_d0.kind == K_SRC);
  assign u      = i_d0.eew;
  assign idx_d  = i_d0.rd_en ? DLEN'(i_data) : idx_r;
  assign src    = i_data;

  // Index of every element slot, per SEW. Vector indices at SEW; vrgatherei16 reads 16-bit
  // element n: SEW 8: e mod DB/2 (half ipart); SEW 16: e; SEW 32/64: ipart * EPE + e.
  for (genvar s = 0; s < 4; s++) begin : gen_ix
    localparam int unsigned EW = 8 << s;
    localparam int unsigned NE = DB >> s;
    always_comb begin
      for (int unsigned e = 0; e < DB; e++) begin
        ix_u[s][e] = '0;
        if (e < NE) begin
          if (i_d0.ei16) begin
            if (s == 0) ix_u[s][e] = XLEN'(idx_d[16*(e&(HALF-1))+:16]);
            else if (s == 1) ix_u[s][e] = XLEN'(idx_d[16*e+:16]);
            else ix_u[s][e] = XLEN'(idx_d[16*((32'(i_d0.ipart)*NE+e)&(HALF-1))+:16]);
          end else begin
            ix_u[s][e] = XLEN'(idx_d[EW*e+:EW]);
          end
        end
      end
    end
  end

  // Decode: valid, source EG, element within the EG
  always_comb begin
    for (int unsigned e = 0; e < DB; e++) begin
      ix[e] = ix_u[u][e];
      if (i_d0.gvx) begin
        sv[e]   = i_d0.s_valid;
        sseg[e] = i_d0.s_seg;
        ssel[e] = i_d0.s_sel;
      end else begin
        sv[e]   = (ix[e][XLEN-1:OFF_W] == '0) && (ix[e][OFF_W-1:0] < i_d0.vlmax);
        sseg[e] = J_W'(ix[e] >> (DB_L2 - 32'(u)));
        ssel[e] = DB_L2'(ix[e]) & DB_L2'((DB >> u) - 1);
      end
      // vrgatherei16 at SEW 8 decodes one half of the slots per IDX step
      if (i_d0.ei16 && (u == 2'd0)) wr_slot[e] = ((e / HALF) == 32'(i_d0.ipart));
      else wr_slot[e] = 1'b1;
    end
  end

  // Per destination byte b (slot b >> u, byte b mod 2^u): source byte sel << u | b mod 2^u.
  always_ff @(posedge i_clk) begin
    if (is_idx) begin
      for (int unsigned b = 0; b < DB; b++) begin
        if (wr_slot[b>>u]) begin
          bv_r[b]   <= sv[b>>u];
          bseg_r[b] <= sseg[b>>u];
          bsel_r[b] <= DB_L2'(ssel[b>>u] << u) | DB_L2'(b & ((1 << u) - 1));
        end
      end
    end
  end

  logic idx_en;
  logic idx_clk;

  assign idx_en = is_idx && i_d0.rd_en;

  pip_icg u_icg_idx (
      .i_clk    (i_clk),
      .i_en     (idx_en),
      .i_test_en(i_scan_en),
      .o_clk    (idx_clk)
  );

  always_ff @(posedge idx_clk) begin
    idx_r <= DLEN'(i_data);
  end

  // Crossbar and accumulator
  always_comb begin
    acc_nxt = acc_r;
    if (is_idx && i_d0.first) acc_nxt = '0;
    if (is_src) begin
      for (int unsigned b = 0; b < DB; b++) begin
        if (bv_r[b] && (bseg_r[b] == i_d0.c)) acc_nxt[b] = src[bsel_r[b]];
      end
    end
  end

  logic acc_clk;

  pip_icg u_icg_acc (
      .i_clk    (i_clk),
      .i_en     (is_idx || is_src),
      .i_test_en(i_scan_en),
      .o_clk    (acc_clk)
  );

  always_ff @(posedge acc_clk) begin
    acc_r <= acc_nxt;
  end

  always_comb begin
    pre         = '0;
    pre.valid   = (is_idx || is_src) && i_d0.emit;
    pre.pop_old = (is_idx || is_src) && i_d0.emit && i_d0.use_old;
    pre.sb_id   = i_d0.sb_id;
    pre.word    = i_d0.wbase + pip_word_t'(i_d0.vj);
    pre.last    = i_d0.last;
    pre.tk      = TK_ELEM;
    pre.eew     = u;
    pre.lo_c    = i_d0.lo_c;
    pre.hi_c    = i_d0.hi_c;
    pre.mask_en = i_d0.mask_en;
    pre.vma     = i_d0.vma;
    pre.vta     = i_d0.vta;
    pre.v0b     = i_v0b;
    pre.data    = pip_eg_t'(acc_nxt);
  end

  // An IDX step precedes the SRC steps of its destination EG.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) idx_seen_r <= 1'b0;
    else if (pre.valid) idx_seen_r <= 1'b0;
    else if (is_idx) idx_seen_r <= 1'b1;
  end

  pip_perm_pre_t pre_dat_r;  // data fields, on a clock gate
  logic pre_valid_r;
  logic pre_pop_old_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pre_valid_r   <= 1'b0;
      pre_pop_old_r <= 1'b0;
    end else begin
      pre_valid_r   <= pre.valid;
      pre_pop_old_r <= pre.pop_old;
    end
  end

  logic pre_clk;

  pip_icg u_icg_pre (
      .i_clk    (i_clk),
      .i_en     (pre.valid),
      .i_test_en(i_scan_en),
      .o_clk    (pre_clk)
  );

  always_ff @(posedge pre_clk) begin
    pre_dat_r.sb_id   <= pre.sb_id;
    pre_dat_r.word    <= pre.word;
    pre_dat_r.last    <= pre.last;
    pre_dat_r.tk      <= pre.tk;
    pre_dat_r.eew     <= pre.eew;
    pre_dat_r.lo_c    <= pre.lo_c;
    pre_dat_r.hi_c    <= pre.hi_c;
    pre_dat_r.ob_c    <= pre.ob_c;
    pre_dat_r.mask_en <= pre.mask_en;
    pre_dat_r.vma     <= pre.vma;
    pre_dat_r.vta     <= pre.vta;
    pre_dat_r.v0b     <= pre.v0b;
    pre_dat_r.data    <= pre.data;
    pre_dat_r.mnew    <= '0;
    pre_dat_r.mone    <= '0;
    pre_dat_r.fflags  <= '0;
    pre_dat_r.xres    <= '0;
    pre_dat_r.valid   <= 1'b0;
    pre_dat_r.pop_old <= 1'b0;
  end

  always_comb begin
    o_pre = pre_dat_r;
    o_pre.valid = pre_valid_r;
    o_pre.pop_old = pre_pop_old_r;
  end

`ifndef SYNTHESIS
  a_src_after_idx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) is_src |-> idx_seen_r)
  else $error("pip_perm_gather: source EG without decoded indices");
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) !$isunknown(
      {go, o_pre.valid}
  ))
  else $error("pip_perm_gather: control unknown");
`endif

endmodule : pip_perm_gather
