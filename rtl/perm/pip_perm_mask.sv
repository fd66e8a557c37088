// pip_perm_mask: mask and scalar datapath of the permute unit (the PERM specification,
// "Datapaths", mask operations).
// Function: vcpop.m and vfirst.m (per-lane population count and lowest set bit of each mask
//   word, running count and first index, scalar result); vmsbf.m, vmsif.m, vmsof.m (prefix OR
//   of each mask word with the state of earlier words, merged bit by bit at the result
//   stage); viota.m (prefix counts of the EG's mask bits with a running count, element values
//   at SEW); vmv.x.s and vfmv.f.s (element 0 of vs2 as the scalar result); completion tokens.
// Latency (pre-token registered at the end of): vmsbf/vmsif/vmsof, MV, CMPL D0 (token on
//   o_res at D0 + 2); vcpop/vfirst D1 (D0 + 3); viota D2 (D0 + 4). One step per cycle.
module pip_perm_mask
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_perm_pkg::*;
(
    // Clock and reset; scan shift opens the register bank clock gates (low when not connected)
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_scan_en = 1'b0,
    // Step in its data cycle D0, its data, v0 bits of its EG and of its mask word
    input  logic                      i_d0_valid,
    input  pip_perm_step_t            i_d0,
    input  pip_eg_t                   i_data,
    input  logic           [  DB-1:0] i_v0b,
    input  logic           [DLEN-1:0] i_v0w,
    // Pre-token (registered)
    output pip_perm_pre_t             o_pre
);

  localparam int unsigned PC_W = 7;  // population count of a lane word
  localparam int unsigned NCH = DB / 8;  // 8-element chunks of a viota EG

  logic            go;
  logic            k_cpop;  // vcpop / vfirst mask word
  logic            k_mset;  // vmsbf / vmsif / vmsof mask word
  logic            k_iota;
  logic [DLEN-1:0] word;
  logic [DLEN-1:0] act_w;
  logic [DLEN-1:0] body_w;
  logic [DLEN-1:0] x;  // active body bits that are set

  assign go = i_d0_valid && (i_d0.path == PATH_MASK);
  assign k_cpop = go && (i_d0.kind == K_MASKW) &&
      ((i_d0.op == PERM_CPOP) || (i_d0.op == PERM_FIRST));
  assign k_mset = go && (i_d0.kind == K_MASKW) &&
      ((i_d0.op == PERM_MSBF) || (i_d0.op == PERM_MSIF) || (i_d0.op == PERM_MSOF));
  assign k_iota = go && (i_d0.kind == K_IOTA);
  assign word = DLEN'(i_data);
  assign act_w = i_d0.mask_en ? i_v0w : '1;
  assign body_w = f_below_dlen(i_d0.hi_c);
  assign x = word & act_w & body_w;

  // ---------------------------------------------------------------------------------------
  // vcpop / vfirst: D0 per lane, D1 running state
  // ---------------------------------------------------------------------------------------
  logic           [NLANES-1:0][PC_W-1:0] pc;
  logic           [NLANES-1:0][     5:0] tz;
  logic           [NLANES-1:0]           lz;  // lane word zero
  logic                                  c_valid_r;
  // Each datapath uses the step fields of its own kinds only.
  /* verilator lint_off UNUSEDSIGNAL */
  pip_perm_step_t                        c_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [NLANES-1:0][PC_W-1:0] c_pc_r;
  logic           [NLANES-1:0][     5:0] c_tz_r;
  logic           [NLANES-1:0]           c_lz_r;

  for (genvar l = 0; l < NLANES; l++) begin : gen_lane
    pip_popcount #(
        .WIDTH(64)
    ) u_pc (
        .i_data (x[64*l+:64]),
        .o_count(pc[l])
    );
    pip_lzc #(
        .WIDTH   (64),
        .TRAILING(1'b1)
    ) u_tz (
        .i_data (x[64*l+:64]),
        .o_count(tz[l]),
        .o_zero (lz[l])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) c_valid_r <= 1'b0;
    else c_valid_r <= k_cpop;
  end

  logic c_clk;

  pip_icg u_icg_c (
      .i_clk    (i_clk),
      .i_en     (k_cpop),
      .i_test_en(i_scan_en),
      .o_clk    (c_clk)
  );

  always_ff @(posedge c_clk) begin
    c_r    <= i_d0;
    c_pc_r <= pc;
    c_tz_r <= tz;
    c_lz_r <= lz;
  end

  logic [CNT_W-1:0] cnt_r;
  logic [CNT_W-1:0] cnt_nxt;
  logic             found_r;
  logic             found_eff;
  logic [ XLEN-1:0] first_r;
  logic [ XLEN-1:0] first_nxt;
  logic             found_nxt;

  always_comb begin
    cnt_nxt = c_r.first ? '0 : cnt_r;
    for (int unsigned l = 0; l < NLANES; l++) cnt_nxt = cnt_nxt + CNT_W'(c_pc_r[l]);
    found_eff = !c_r.first && found_r;
    found_nxt = found_eff;
    first_nxt = first_r;
    for (int l = NLANES - 1; l >= 0; l--) begin
      if (!found_eff && !c_lz_r[l]) begin
        found_nxt = 1'b1;
        first_nxt = (XLEN'(c_r.vj) << DLEN_L2) + XLEN'(64 * l) + XLEN'(c_tz_r[l]);
      end
    end
  end

  logic cnt_clk;

  pip_icg u_icg_cnt (
      .i_clk    (i_clk),
      .i_en     (c_valid_r),
      .i_test_en(i_scan_en),
      .o_clk    (cnt_clk)
  );

  always_ff @(posedge cnt_clk) begin
    cnt_r   <= cnt_nxt;
    found_r <= found_nxt;
    first_r <= first_nxt;
  end

  // ---------------------------------------------------------------------------------------
  // vmsbf / vmsif / vmsof: D0
  // ---------------------------------------------------------------------------------------
  logic [DLEN-1:0] por;  // inclusive prefix OR
  logic [DLEN-1:0] p;  // a set bit below i, in this or an earlier word
  logic [DLEN-1:0] r_set;
  logic            mfound_r;
  logic            mfound_eff;

  always_comb begin
    por = x;
    for (int unsigned l = 0; l < DLEN_L2; l++) por = por | (por << (1 << l));
    mfound_eff = !i_d0.first && mfound_r;
    p = {por[DLEN-2:0], 1'b0} | {DLEN{mfound_eff}};
    case (i_d0.op)
      PERM_MSBF: r_set = ~p & ~x;
      PERM_MSIF: r_set = ~p;
      default:   r_set = ~p & x;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mfound_r <= 1'b0;
    else if (k_mset) mfound_r <= mfound_eff || (x != '0);
  end

  // ---------------------------------------------------------------------------------------
  // viota: D0 chunk prefix counts, D1 chunk bases, D2 element values
  // ---------------------------------------------------------------------------------------
  logic           [ DLEN-1:0]            vmask_r;  // vs2 mask word
  logic           [   DB-1:0]            ish;
  logic           [   DB-1:0]            ibits;
  logic           [   DB-1:0][      2:0] ipre;  // exclusive count within the 8-element chunk
  logic           [  NCH-1:0][      3:0] itot;
  logic                                  i1_valid_r;
  pip_perm_step_t                        i1_r;
  logic           [   DB-1:0][      2:0] i1_pre_r;
  logic           [  NCH-1:0][      3:0] i1_tot_r;
  logic           [   DB-1:0]            i1_v0b_r;
  logic           [CNT_W-1:0]            icnt_r;
  logic           [  NCH-1:0][CNT_W-1:0] ibase;
  logic           [CNT_W-1:0]            icnt_nxt;
  logic                                  i2_valid_r;
  // Each datapath uses the step fields of its own kinds only.
  /* verilator lint_off UNUSEDSIGNAL */
  pip_perm_step_t                        i2_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [   DB-1:0][      2:0] i2_pre_r;
  logic           [  NCH-1:0][CNT_W-1:0] i2_base_r;
  logic           [   DB-1:0]            i2_v0b_r;
  logic           [   DB-1:0][      7:0] ival;

  logic                                  vmask_clk;

  pip_icg u_icg_vmask (
      .i_clk    (i_clk),
      .i_en     (go && (i_d0.kind == K_MASKW) && (i_d0.op == PERM_IOTA)),
      .i_test_en(i_scan_en),
      .o_clk    (vmask_clk)
  );

  always_ff @(posedge vmask_clk) begin
    vmask_r <= word;
  end

  assign ish = DB'(vmask_r >> (((DLEN_L2 + J_W)'(i_d0.vj) << (DB_L2 - 32'(i_d0.eew))) &
                           (DLEN_L2 + J_W)'(DLEN - 1)));
  assign ibits = ish & f_eslots(i_d0.eew) & f_below_db(i_d0.hi_c) & (i_d0.mask_en ? i_v0b : '1);

  always_comb begin
    for (int unsigned ch = 0; ch < NCH; ch++) begin
      logic [3:0] run;
      run = '0;
      for (int unsigned k = 0; k < 8; k++) begin
        ipre[8*ch+k] = run[2:0];
        run = run + 4'(ibits[8*ch+k]);
      end
      itot[ch] = run;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      i1_valid_r <= 1'b0;
      i2_valid_r <= 1'b0;
    end else begin
      i1_valid_r <= k_iota;
      i2_valid_r <= i1_valid_r;
    end
  end

  logic i1_clk;

  pip_icg u_icg_i1 (
      .i_clk    (i_clk),
      .i_en     (k_iota),
      .i_test_en(i_scan_en),
      .o_clk    (i1_clk)
  );

  always_ff @(posedge i1_clk) begin
    i1_r     <= i_d0;
    i1_pre_r <= ipre;
    i1_tot_r <= itot;
    i1_v0b_r <= i_v0b;
  end

  always_comb begin
    icnt_nxt = i1_r.first ? '0 : icnt_r;
    for (int unsigned ch = 0; ch < NCH; ch++) begin
      ibase[ch] = icnt_nxt;
      icnt_nxt  = icnt_nxt + CNT_W'(i1_tot_r[ch]);
    end
  end

  logic i2_clk;

  pip_icg u_icg_i2 (
      .i_clk    (i_clk),
      .i_en     (i1_valid_r),
      .i_test_en(i_scan_en),
      .o_clk    (i2_clk)
  );

  always_ff @(posedge i2_clk) begin
    icnt_r    <= icnt_nxt;
    i2_r      <= i1_r;
    i2_pre_r  <= i1_pre_r;
    i2_base_r <= ibase;
    i2_v0b_r  <= i1_v0b_r;
  end

  // Element values at SEW (truncated), element e in bytes [e << u, (e + 1) << u)
  always_comb begin
    logic [CNT_W-1:0] v;
    v    = '0;
    ival = '0;
    for (int unsigned s = 0; s < 4; s++) begin
      if (32'(i2_r.eew) == s) begin
        for (int unsigned e = 0; e < (DB >> s); e++) begin
          v = i2_base_r[e/8] + CNT_W'(i2_pre_r[e]);
          for (int unsigned k = 0; k < (1 << s); k++) ival[(e<<s)+k] = 8'(64'(v) >> (8 * k));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Pre-tokens
  // ---------------------------------------------------------------------------------------
  // The mask datapath has no FP flags.
  /* verilator lint_off UNUSEDSIGNAL */
  pip_perm_pre_t pre;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [63:0] e0;  // element 0 of vs2, sign-extended / NaN-boxed

  always_comb begin
    case (i_d0.eew)
      2'd0: e0 = 64'($signed(i_data[0][7:0]));
      2'd1: e0 = 64'($signed(i_data[0][15:0]));
      2'd2: begin
        if (i_d0.op == PERM_FMV_FS) e0 = {32'hFFFF_FFFF, i_data[0][31:0]};
        else e0 = 64'($signed(i_data[0][31:0]));
      end
      default: e0 = i_data[0];
    endcase
  end

  always_comb begin
    pre = '0;
    if (k_mset) begin
      pre.valid   = 1'b1;
      pre.pop_old = i_d0.use_old;
      pre.sb_id   = i_d0.sb_id;
      pre.word    = i_d0.wbase + pip_word_t'(i_d0.vj);
      pre.last    = i_d0.last;
      pre.tk      = TK_MASK;
      pre.data    = pip_eg_t'(r_set);
      pre.mnew    = body_w & act_w;
      pre.mone    = (body_w & ~act_w & {DLEN{i_d0.vma}}) | ~body_w;
    end else if (go && ((i_d0.kind == K_MV) || (i_d0.kind == K_CMPL))) begin
      pre.valid = 1'b1;
      pre.sb_id = i_d0.sb_id;
      pre.last  = 1'b1;
      pre.tk    = TK_NOWR;
      pre.word  = i_d0.wbase;
      if (i_d0.kind == K_MV) pre.xres = e0;
      else if (i_d0.op == PERM_FIRST) pre.xres = '1;
    end else if (c_valid_r && c_r.emit) begin
      pre.valid = 1'b1;
      pre.sb_id = c_r.sb_id;
      pre.last  = 1'b1;
      pre.tk    = TK_NOWR;
      pre.word  = c_r.wbase;
      if (c_r.op == PERM_CPOP) pre.xres = XLEN'(cnt_nxt);
      else pre.xres = found_nxt ? first_nxt : '1;
    end else if (i2_valid_r) begin
      pre.valid   = 1'b1;
      pre.pop_old = i2_r.use_old;
      pre.sb_id   = i2_r.sb_id;
      pre.word    = i2_r.wbase + pip_word_t'(i2_r.vj);
      pre.last    = i2_r.last;
      pre.tk      = TK_ELEM;
      pre.eew     = i2_r.eew;
      pre.lo_c    = '0;
      pre.hi_c    = i2_r.hi_c;
      pre.mask_en = i2_r.mask_en;
      pre.vma     = i2_r.vma;
      pre.vta     = i2_r.vta;
      pre.v0b     = i2_v0b_r;
      pre.data    = pip_eg_t'(ival);
    end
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
    pre_dat_r.mnew    <= pre.mnew;
    pre_dat_r.mone    <= pre.mone;
    pre_dat_r.fflags  <= '0;
    pre_dat_r.xres    <= pre.xres;
    pre_dat_r.valid   <= 1'b0;
    pre_dat_r.pop_old <= 1'b0;
  end

  always_comb begin
    o_pre = pre_dat_r;
    o_pre.valid = pre_valid_r;
    o_pre.pop_old = pre_pop_old_r;
  end

`ifndef SYNTHESIS
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) $onehot0(
      {
        k_mset || (go && ((i_d0.kind == K_MV) || (i_d0.kind == K_CMPL))),
        c_valid_r && c_r.emit,
        i2_valid_r
      }
  ))
  else $error("pip_perm_mask: two pre-tokens in one cycle");
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) !$isunknown(
      {go, c_valid_r, i1_valid_r, i2_valid_r, o_pre.valid}
  ))
  else $error("pip_perm_mask: control unknown");
`endif

endmodule : pip_perm_mask
