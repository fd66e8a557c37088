// pip_perm_fred: FP reduction engine of the permute unit (the PERM specification,
// "Datapaths", FP reductions, and "FP reductions: where the operations run").
// Function: vfredosum/vfwredosum add the active elements to vs1[0] in element order on adder 0;
//   vfredusum, vfwredusum, vfredmin, vfredmax run the tree order on NLANES private adders
//   (pip_perm_fadd, 4 cycles) or comparators (pip_perm_fcmp): source EGs
//   from a FBUF_DEPTH-entry buffer become leaves (identities for inactive and tail elements),
//   are paired per level as a binary counter (one partial held per level), folded, combined
//   across lanes, within word 0 and with vs1[0]; vfredmin/vfredmax without an active element
//   give vs1[0] unchanged. A row is one operation on every lane word.
//   Rows are decided one cycle ahead from the tags and registered as select codes; the
//   execution stage (pip_perm_fred_units) selects the operands and drives the units.
// Handshakes: buffer credits are taken at launch and returned (o_fb_give) when an EG is taken.
// Latency: a row decided in cycle t executes in t+1; the row that uses its result is decided
//   when the result's tag reaches the last stage and executes in the cycle the result returns:
//   4 cycles per level or ordered element (sums), 1 per level (min/max). FIN: pre-token
//   registered at the end of its D0 (token on o_res at D0 + 2).
module pip_perm_fred
  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_perm_pkg::*;
#(
    parameter int unsigned FBUF_DEPTH = 6
) (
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
    // FIN granted (clears the ready flag) and the ready flag
    input  logic                    i_fin_take,
    output logic                    o_ready,
    // One buffer credit returned
    output logic                    o_fb_give,
    // Pre-token (registered)
    output pip_perm_pre_t           o_pre,
    // Status
    output logic                    o_idle
);

  localparam int unsigned FB_CNT_W = $clog2(FBUF_DEPTH + 1);
  localparam int unsigned FE_W = (FEPE > 1) ? $clog2(FEPE) : 1;
  localparam int unsigned LAT = 4;  // adder latency (pip_perm_fadd)
  // Partials are held for levels 0 .. J_W - 1; a value of level J_W sums every source EG of a
  // group of 8 registers and goes straight on to the lane steps.
  localparam int unsigned NH = J_W;
  localparam int unsigned NH_W = $clog2(NH + 1);
  localparam logic [2:0] RM_RDN = 3'd2;
  localparam int unsigned NV_BIT = 4;

  if (FBUF_DEPTH < 1) begin : gen_depth_check
    $error("pip_perm_fred: FBUF_DEPTH must be at least 1");
  end
  if (VRF_RD_LAT > LAT) begin : gen_lat_check
    $error("pip_perm_fred: the early FIN grant needs VRF_RD_LAT <= the adder latency");
  end

  // Row kinds
  typedef enum logic [2:0] {
    RK_PAIR  = 3'd0,  // pairing of level lvl - 1 into level lvl
    RK_WLEAF = 3'd1,  // widening leaf (returns as a level-0 value)
    RK_FOLD  = 3'd2,
    RK_LANE  = 3'd3,
    RK_WORD  = 3'd4,
    RK_ROOT  = 3'd5,
    RK_ORD   = 3'd6   // one element of an ordered sum
  } rk_e;

  typedef struct packed {
    logic            valid;
    rk_e             kind;
    logic [NH_W-1:0] lvl;    // RK_PAIR: level of the result; RK_LANE: lane step
  } tag_t;

  typedef struct packed {
    pip_eg_t         data;
    logic [FEPE-1:0] act;   // active body elements (binary32 slots; binary64 uses the low half)
    logic            last;
  } fb_ent_t;

  // ---------------------------------------------------------------------------------------
  // Source buffer
  // ---------------------------------------------------------------------------------------
  logic                   go;
  fb_ent_t                fb_in;
  // Slots of FP elements only (SEW >= 32).
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [      DB-1:0] act_db;
  /* verilator lint_on UNUSEDSIGNAL */
  fb_ent_t                head;
  logic                   head_valid;
  logic                   fb_pop;
  logic    [FB_CNT_W-1:0] fb_count;
  logic                   fb_full;
  logic                   fb_empty;
  logic                   fb_push_ready;

  assign go = i_d0_valid && (i_d0.path == PATH_FRED);
  assign fb_in.data = i_data;
  assign act_db = (i_d0.mask_en ? i_v0b : {DB{1'b1}}) & f_below_db(i_d0.hi_c) & f_eslots(i_d0.eew);
  assign fb_in.act = act_db[FEPE-1:0];
  assign fb_in.last = i_d0.vj == i_d0.jhi;

  pip_fifo #(
      .DEPTH     (FBUF_DEPTH),
      .T         (fb_ent_t),
      .CHECK_PUSH(1'b1),
      .CHECK_POP (1'b1)
  ) u_fb (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(go && (i_d0.kind == K_SRC)),
      .o_push_ready(fb_push_ready),
      .i_push_data (fb_in),
      .o_pop_valid (head_valid),
      .i_pop_ready (fb_pop),
      .o_pop_data  (head),
      .o_count     (fb_count),
      .o_full      (fb_full),
      .o_empty     (fb_empty)
  );

  // ---------------------------------------------------------------------------------------
  // Instruction state (loaded by VS1)
  // ---------------------------------------------------------------------------------------
  logic         [         2:0] frm_r;
  logic                        s32_r;  // binary32 elements
  logic                        widen_r;  // vfwredusum / vfwredosum
  logic                        ord_r;  // ordered sum
  logic                        mm_r;  // min / max
  logic                        max_r;
  logic         [        63:0] s1_r;  // vs1[0]
  logic         [        63:0] acc_r;  // ordered accumulator, then the result
  logic         [FFLAGS_W-1:0] fl_r;
  logic                        vs1_go;
  pip_perm_op_e                vs1_op;

  assign vs1_go = go && (i_d0.kind == K_VS1);
  assign vs1_op = i_d0.op;

  logic vs1_clk;

  pip_icg u_icg_vs1 (
      .i_clk    (i_clk),
      .i_en     (vs1_go),
      .i_test_en(i_scan_en),
      .o_clk    (vs1_clk)
  );

  // The instruction's controls stay on i_clk; vs1[0] loads on a clock gate.
  always_ff @(posedge i_clk) begin
    if (vs1_go) begin
      frm_r   <= i_d0.frm;
      s32_r   <= (i_d0.eew == 2'd2);
      widen_r <= (vs1_op == PERM_FWREDUSUM) || (vs1_op == PERM_FWREDOSUM);
      ord_r   <= (vs1_op == PERM_FREDOSUM) || (vs1_op == PERM_FWREDOSUM);
      mm_r    <= (vs1_op == PERM_FREDMIN) || (vs1_op == PERM_FREDMAX);
      max_r   <= (vs1_op == PERM_FREDMAX);
    end
  end

  always_ff @(posedge vs1_clk) begin
    s1_r <= i_data[0];
  end

  // Width of the tree's operations: binary32 slots only for single-width binary32.
  logic t32;
  assign t32 = s32_r && !widen_r;

  // An active element was taken from the buffer (tree order). vfredmin and vfredmax without
  // one copy vs1[0]: their root row operates on no lane word (no comparison, no flag) and the
  // accumulator keeps vs1[0], loaded by VS1. The flag is set long before the root is decided
  // (the fold and the lane steps follow the last leaf).
  logic act_seen_r;
  logic mm_copy;
  assign mm_copy = mm_r && !act_seen_r;

  // Identity of a slot (sums: -0.0, +0.0 under RDN; min/max: the canonical NaN)
  logic [63:0] id64;
  logic [31:0] id32;
  assign id64 = mm_r ? 64'h7ff8_0000_0000_0000 : {(frm_r != RM_RDN), 63'h0};
  assign id32 = mm_r ? 32'h7fc0_0000 : {(frm_r != RM_RDN), 31'h0};

  // ---------------------------------------------------------------------------------------
  // Tags of the rows in flight, in decision time: the row in the last stage (arr) returns
  // from the units in the next cycle, the execution cycle of the row decided now.
  // ---------------------------------------------------------------------------------------
  tag_t tag_r[LAT];
  tag_t arr;  // row whose result returns in the next cycle
  logic in_flight;  // rows decided earlier, not returning in the next cycle

  always_comb begin
    arr = mm_r ? tag_r[0] : tag_r[LAT-1];
    in_flight = 1'b0;
    if (!mm_r) begin
      for (int unsigned i = 0; i < LAT - 1; i++) in_flight |= tag_r[i].valid;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Partials per level
  // ---------------------------------------------------------------------------------------
  logic [NH-1:0] hold_v_r;
  logic          leaves_done_r;  // the last source EG was taken
  logic          fold_r;  // the fold or the lane steps have started
  logic [NH-1:0] k1_oh;  // lowest full level
  logic [NH-1:0] k2_oh;  // second lowest full level

  always_comb begin
    logic seen1;
    logic seen2;
    k1_oh = '0;
    k2_oh = '0;
    seen1 = 1'b0;
    seen2 = 1'b0;
    for (int unsigned k = 0; k < NH; k++) begin
      if (hold_v_r[k] && seen1 && !seen2) begin
        k2_oh[k] = 1'b1;
        seen2 = 1'b1;
      end
      if (hold_v_r[k] && !seen1) begin
        k1_oh[k] = 1'b1;
        seen1 = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Leaves of the buffer head: identities for inactive and tail slots; for vfwredusum the
  // binary32 elements of each word, both converted exactly to binary64.
  // ---------------------------------------------------------------------------------------
  pip_eg_t              leaf;
  pip_eg_t              leaf_lo;  // vfwredusum: lower element converted to binary64
  pip_eg_t              leaf_hi;  // vfwredusum: upper element converted to binary64
  logic    [NLANES-1:0] leaf_nv;  // a conversion saw a signalling NaN

  always_comb begin
    for (int unsigned l = 0; l < NLANES; l++) begin
      logic [31:0] lo;
      logic [31:0] hi;
      logic [64:0] cv;
      logic [64:0] cvl;
      lo = head.act[2*l] ? head.data[l][31:0] : id32;
      hi = head.act[2*l+1] ? head.data[l][63:32] : id32;
      if (s32_r) leaf[l] = {hi, lo};
      else leaf[l] = head.act[l] ? head.data[l] : id64;
      cv = f_cvt(hi);
      cvl = f_cvt(lo);
      leaf_lo[l] = cvl[63:0];
      leaf_hi[l] = cv[63:0];
      leaf_nv[l] = cv[64] || cvl[64];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Ordered sums: lowest active element of the head not yet sent
  // ---------------------------------------------------------------------------------------
  logic [FEPE-1:0] done_r;
  logic [FEPE-1:0] rem;
  logic [FE_W-1:0] nxt;
  logic [    63:0] elem;
  logic [    64:0] elem_cv;  // vfwredosum: the element converted to binary64, {NV, value}
  logic [    63:0] elem_op;  // the adder operand
  logic            elem_nv;
  logic            wait_r;  // an ordered element is in the adder

  assign rem = head.act & ~done_r;

  always_comb begin
    nxt = '0;
    for (int i = FEPE - 1; i >= 0; i--) begin
      if (rem[i]) nxt = FE_W'(i);
    end
  end

  always_comb begin
    elem = '0;
    for (int unsigned e = 0; e < FEPE; e++) begin
      if (32'(nxt) == e) begin
        if (s32_r) elem = 64'(head.data[e/2][32*(e%2)+:32]);
        else if (e < NLANES) elem = head.data[e];
      end
    end
  end

  assign elem_cv = f_cvt(elem[31:0]);
  assign elem_op = widen_r ? elem_cv[63:0] : elem;
  assign elem_nv = widen_r && elem_cv[64];

  // ---------------------------------------------------------------------------------------
  // Row decision, in priority: the next step of the row returning in the next cycle, the fold
  // start, the buffer head. The decision is registered (row_r) and executes in the next
  // cycle, with operands named by select codes: the partials as they are then (every write
  // to them executes in the execution stage too), the returning result, the registered head
  // operands (pre_a_r, pre_c_r), vs1[0] and the accumulator.
  // ---------------------------------------------------------------------------------------
  pip_fred_row_t          row;
  rk_e                    row_kind;
  logic                   arr_pair;  // returning value pairs at its level
  logic                   arr_store;  // returning value is kept at its level
  logic                   fold_go;
  logic                   head_take;  // tree mode takes the head this cycle
  logic                   head_store;  // ... into level 0 without a row
  logic                   ord_issue;
  logic                   res_done;  // the root returns in the next cycle: the result is final
  logic          [NH-1:0] hold_clr;
  logic                   tree_mode;
  logic                   arr_level;  // the returning row carries a pairing value

  assign tree_mode = !ord_r;
  assign arr_level = arr.valid && ((arr.kind == RK_PAIR) || (arr.kind == RK_WLEAF));
  logic arr_full;  // the returning row's level holds a partial
  assign arr_full = (hold_v_r & (NH'(1) << arr.lvl)) != '0;
  logic arr_top;  // the returning value sums all 2^J_W source EGs
  assign arr_top = arr_level && (32'(arr.lvl) == J_W);
  assign arr_pair = arr_level && !arr_top && arr_full;
  assign arr_store = arr_level && !arr_top && !arr_full;
  assign fold_go = tree_mode && leaves_done_r && !fold_r && !arr.valid && !in_flight &&
      (hold_v_r != '0);

  always_comb begin
    row         = '0;
    row.act     = '1;
    row.eact    = t32 ? 2'b11 : 2'b01;
    row.s32     = t32;
    row.a_sel   = FA_HOLD;
    row.c_sel   = FC_RSP;
    row.st_oh   = arr_store ? (NH'(1) << arr.lvl) : '0;
    row.acc_upd = ord_r && arr.valid;
    row_kind    = RK_PAIR;
    head_take   = 1'b0;
    head_store  = 1'b0;
    ord_issue   = 1'b0;
    res_done    = 1'b0;
    hold_clr    = '0;
    if (arr_pair) begin
      // op(partial of the level, result)
      row.valid = 1'b1;
      row_kind  = RK_PAIR;
      row.lvl   = arr.lvl + FH_W'(1);
      row.ha_oh = NH'(1) << arr.lvl;
      hold_clr  = NH'(1) << arr.lvl;
    end else if (arr_top) begin
      row.valid = 1'b1;
      row_kind  = RK_LANE;
      row.lvl   = '0;
    end else if (arr.valid && (arr.kind == RK_FOLD)) begin
      if (hold_v_r != '0) begin
        row.valid = 1'b1;
        row_kind  = RK_FOLD;
        row.ha_oh = k1_oh;
        hold_clr  = k1_oh;
      end else begin
        row.valid = 1'b1;
        row_kind  = RK_LANE;
        row.lvl   = '0;
      end
    end else if (arr.valid && (arr.kind == RK_LANE) && (32'(arr.lvl) + 1 < NL_L2)) begin
      row.valid = 1'b1;
      row_kind  = RK_LANE;
      row.lvl   = arr.lvl + FH_W'(1);
    end else if (arr.valid && (arr.kind == RK_LANE) && t32) begin
      row.valid = 1'b1;
      row_kind  = RK_WORD;
    end else if (arr.valid && ((arr.kind == RK_LANE) || (arr.kind == RK_WORD))) begin
      row.valid = 1'b1;
      row_kind  = RK_ROOT;
    end else if (arr.valid && (arr.kind == RK_ROOT)) begin
      res_done    = 1'b1;
      row.acc_upd = !mm_copy;
    end else if (fold_go) begin
      row.valid = 1'b1;
      if (k2_oh != '0) begin
        // op(second lowest partial, lowest partial)
        row_kind  = RK_FOLD;
        row.ha_oh = k2_oh;
        row.c_sel = FC_HOLD;
        row.hc_oh = k1_oh;
        hold_clr  = k1_oh | k2_oh;
      end else begin
        // The lane steps start from the one partial left.
        row_kind   = RK_LANE;
        row.lvl    = '0;
        row.x_hold = 1'b1;
        row.hc_oh  = k1_oh;
        hold_clr   = k1_oh;
      end
    end
    // Lane, word and root steps from x (the result, or a partial for x_hold)
    if (row.valid && (row_kind == RK_LANE)) begin
      row.a_sel = FA_X;
      row.c_sel = FC_XPERM;
      for (int unsigned l = 0; l < NLANES; l++) begin
        row.act[l] = (l < (NLANES >> (32'(row.lvl) + 1)));
      end
    end else if (row.valid && (row_kind == RK_WORD)) begin
      row.act   = NLANES'(1);
      row.eact  = 2'b01;
      row.a_sel = FA_XLO;
      row.c_sel = FC_XHI;
    end else if (row.valid && (row_kind == RK_ROOT)) begin
      row.act   = mm_copy ? '0 : NLANES'(1);
      row.eact  = 2'b01;
      row.a_sel = FA_S1;
      row.c_sel = FC_RSP;
    end
    // The buffer head when the units are free (tree), or the ordered element
    if (tree_mode && head_valid && !row.valid && !leaves_done_r) begin
      if (widen_r) begin
        row.valid = 1'b1;
        row_kind  = RK_WLEAF;
        row.lvl   = '0;
        row.eact  = 2'b01;
        row.s32   = 1'b0;
        row.a_sel = FA_PRE;
        row.c_sel = FC_PRE;
        head_take = 1'b1;
      end else if (hold_v_r[0] && !hold_clr[0]) begin
        row.valid = 1'b1;
        row_kind  = RK_PAIR;
        row.lvl   = FH_W'(1);
        row.ha_oh = NH'(1);
        row.c_sel = FC_PRE;
        hold_clr  = NH'(1);
        head_take = 1'b1;
      end else if (!hold_v_r[0]) begin
        head_take  = 1'b1;
        head_store = 1'b1;
      end
    end else if (tree_mode && head_valid && !leaves_done_r && !widen_r && !hold_v_r[0]) begin
      // A row is issued by the returning value; the head still fills level 0.
      head_take  = 1'b1;
      head_store = 1'b1;
    end
    if (ord_r && head_valid && (!wait_r || arr.valid) && (rem != '0)) begin
      ord_issue = 1'b1;
      row.valid = 1'b1;
      row_kind  = RK_ORD;
      row.act   = NLANES'(1);
      row.eact  = 2'b01;
      row.s32   = s32_r && !widen_r;
      row.a_sel = FA_PRE;
      row.c_sel = arr.valid ? FC_RSP : FC_ACC;
    end
    row.st_pre = head_store;
  end

  // Head pops: tree mode takes it; ordered mode pops an EG without elements left.
  // Ordered sums: an EG is popped in the cycle its last active element issues (or at once when
  // it has none); the result is final when the last EG is popped and its last element has
  // returned.
  logic            ord_pop;
  logic            ord_last_r;  // the last EG of an ordered sum was popped
  logic            ord_final;
  logic [FEPE-1:0] rem_left;
  assign rem_left = rem & ~(ord_issue ? (FEPE'(1) << nxt) : '0);
  assign ord_pop = ord_r && head_valid && (rem_left == '0);
  assign ord_final = ord_r && (ord_last_r || (ord_pop && head.last)) && !ord_issue &&
      (!wait_r || arr.valid);
  assign fb_pop = head_take || ord_pop;

  // ---------------------------------------------------------------------------------------
  // Execution stage: the registered row, the head operands and the units
  // ---------------------------------------------------------------------------------------
  pip_fred_row_t                row_r;
  pip_eg_t                      pre_a_r;  // widening leaf's lower half, or the ordered element
  pip_eg_t                      pre_c_r;  // leaf, or the widening leaf's upper half
  pip_eg_t                      rsp;
  logic          [FFLAGS_W-1:0] rsp_fl;
  logic                         rsp_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_r <= '0;
    end else begin
      row_r <= row;
    end
  end

  logic pre_clk;

  pip_icg u_icg_pre (
      .i_clk    (i_clk),
      .i_en     (head_take || ord_issue),
      .i_test_en(i_scan_en),
      .o_clk    (pre_clk)
  );

  always_ff @(posedge pre_clk) begin
    pre_a_r <= leaf_lo;
    if (ord_r) begin
      pre_a_r    <= '0;
      pre_a_r[0] <= elem_op;
    end
    pre_c_r <= widen_r ? leaf_hi : leaf;
  end

  pip_perm_fred_units u_units (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_scan_en  (i_scan_en),
      .i_x        (row_r),
      .i_frm      (frm_r),
      .i_mm       (mm_r),
      .i_max      (max_r),
      .i_pre_a    (pre_a_r),
      .i_pre_c    (pre_c_r),
      .i_s1       (s1_r),
      .i_acc      (acc_r),
      .o_rsp      (rsp),
      .o_rsp_fl   (rsp_fl),
      .o_rsp_valid(rsp_valid)
  );

  // ---------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------
  logic ready_r;
  logic taken_r;  // the FIN was granted while the root row was in flight
  logic last_taken;
  logic root_late;  // the root row returns soon enough for a FIN granted now

  assign last_taken = head_take && head.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned i = 0; i < LAT; i++) tag_r[i] <= '0;
      hold_v_r      <= '0;
      leaves_done_r <= 1'b0;
      fold_r        <= 1'b0;
      wait_r        <= 1'b0;
      done_r        <= '0;
      ready_r       <= 1'b0;
      taken_r       <= 1'b0;
      ord_last_r    <= 1'b0;
      act_seen_r    <= 1'b0;
    end else begin
      tag_r[0].valid <= row.valid;
      tag_r[0].kind  <= row_kind;
      tag_r[0].lvl   <= row.lvl;
      // Min/max rows return from tag_r[0]; the later stages carry adder rows only.
      for (int unsigned i = 1; i < LAT; i++) tag_r[i] <= mm_r ? '0 : tag_r[i-1];
      if (vs1_go) begin
        hold_v_r      <= '0;
        leaves_done_r <= 1'b0;
        fold_r        <= 1'b0;
        act_seen_r    <= 1'b0;
      end else begin
        hold_v_r <= (hold_v_r & ~hold_clr) | (arr_store ? (NH'(1) << arr.lvl) : '0) |
            (head_store ? NH'(1) : '0);
        if (last_taken) leaves_done_r <= 1'b1;
        if (fold_go) fold_r <= 1'b1;
        if (head_take && (head.act != '0)) act_seen_r <= 1'b1;
      end
      if (ord_issue) wait_r <= 1'b1;
      else if (arr.valid && ord_r) wait_r <= 1'b0;
      if (ord_pop) done_r <= '0;
      else if (ord_issue) done_r <= done_r | (FEPE'(1) << nxt);
      if (vs1_go || ord_final) ord_last_r <= 1'b0;
      else if (ord_pop && head.last) ord_last_r <= 1'b1;
      // A FIN granted while the root row was in flight leaves no ready flag behind.
      if (ord_final || res_done) begin
        ready_r <= !(taken_r || i_fin_take);
        taken_r <= 1'b0;
      end else if (i_fin_take) begin
        if (ready_r) ready_r <= 1'b0;
        else taken_r <= 1'b1;
      end
    end
  end

  // The accumulator and the flags (datapath registers with enables). The accumulator loads
  // the result in its execution cycle (the cycle after its tag left the last stage); the flags
  // collect every answer of the units.
  logic acc_en;
  logic acc_clk;

  assign acc_en = vs1_go || row_r.acc_upd;

  pip_icg u_icg_acc (
      .i_clk    (i_clk),
      .i_en     (acc_en),
      .i_test_en(i_scan_en),
      .o_clk    (acc_clk)
  );

  always_ff @(posedge acc_clk) begin
    acc_r <= vs1_go ? i_data[0] : rsp[0];
  end

  always_ff @(posedge i_clk) begin
    if (vs1_go) begin
      fl_r <= '0;
    end else begin
      fl_r <= fl_r | rsp_fl | ((head_take && widen_r) ? (FFLAGS_W'(|leaf_nv) << NV_BIT) : '0) |
          ((ord_issue && elem_nv) ? (FFLAGS_W'(1) << NV_BIT) : '0);
    end
  end

  // The FIN's data cycle comes VRF_RD_LAT cycles after its grant and must find the result in
  // acc_r: the root row (or the last ordered element) returns from the units one cycle after
  // its tag leaves stage LAT - 1, so it returns within VRF_RD_LAT - 1 cycles when its tag is
  // in stage LAT - VRF_RD_LAT + 1 or later (min/max: in stage 0).
  always_comb begin
    root_late = 1'b0;
    if (ord_r) begin
      // The one element in flight after the last EG's pop is the last one.
      for (int unsigned i = LAT - VRF_RD_LAT + 1; i < LAT; i++) begin
        root_late |= ord_last_r && tag_r[i].valid;
      end
    end else if (mm_r) begin
      root_late = tag_r[0].valid && (tag_r[0].kind == RK_ROOT);
    end else begin
      for (int unsigned i = LAT - VRF_RD_LAT + 1; i < LAT; i++) begin
        root_late |= tag_r[i].valid && (tag_r[i].kind == RK_ROOT);
      end
    end
  end

  assign o_fb_give = fb_pop;
  assign o_ready   = ready_r || (root_late && !taken_r);
  logic any_tag;
  always_comb begin
    any_tag = 1'b0;
    for (int unsigned i = 0; i < LAT; i++) any_tag |= tag_r[i].valid;
  end
  logic exec_busy;  // the execution stage issues a row or writes a partial or the accumulator
  assign exec_busy = row_r.valid || (row_r.st_oh != '0) || row_r.st_pre || row_r.acc_upd;
  assign o_idle = fb_empty && !wait_r && !ready_r && !any_tag && !ord_last_r && !exec_busy;

  // FIN: the accumulator into element 0 of vd (f_fin_pre, the result merge of both reduction
  // datapaths). The data fields load at a FIN and have no reset; valid and pop_old are control
  // state, cleared by reset and in every cycle without a FIN.
  logic fin;
  assign fin = go && (i_d0.kind == K_FIN);

  pip_perm_pre_t fin_pre;
  pip_perm_pre_t pre_r;  // data fields, on a clock gate enabled by a FIN
  logic          pre_valid_r;
  logic          pre_pop_old_r;
  logic          fin_clk;

  assign fin_pre = f_fin_pre(i_d0, acc_r, fl_r);

  pip_icg u_icg_fin (
      .i_clk    (i_clk),
      .i_en     (fin),
      .i_test_en(i_scan_en),
      .o_clk    (fin_clk)
  );

  always_ff @(posedge fin_clk) begin
    pre_r <= fin_pre;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !fin) begin
      pre_valid_r   <= 1'b0;
      pre_pop_old_r <= 1'b0;
    end else begin
      pre_valid_r   <= fin_pre.valid;
      pre_pop_old_r <= fin_pre.pop_old;
    end
  end

  always_comb begin
    o_pre         = pre_r;
    o_pre.valid   = pre_valid_r;
    o_pre.pop_old = pre_pop_old_r;
  end

  logic unused;
  always_comb begin
    // The accumulator takes lane word 0 of the result.
    unused = ^{fb_count, fb_full, fb_push_ready, rsp[NLANES-1:1]};
  end

`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    go && (i_d0.kind == K_SRC) |-> !fb_full)
  else $error("pip_perm_fred: buffer push while full");
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) rsp_valid |-> $past(
      arr.valid
  ))
  else $error("pip_perm_fred: unit response without a row");
  a_top_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    arr_top |-> (hold_v_r == '0))
  else $error("pip_perm_fred: partials left beside the top-level value");
  a_level_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    arr_store |-> !(head_store && (arr.lvl == '0)))
  else $error("pip_perm_fred: two values for one level in one cycle");
  a_fold_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    fold_go |-> !in_flight && !arr.valid)
  else $error("pip_perm_fred: fold started with a row in flight");
  a_fin_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    fin |-> !any_tag && !wait_r && !exec_busy)
  else $error("pip_perm_fred: FIN before its result");
  a_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) i_fin_take |-> o_ready)
  else $error("pip_perm_fred: FIN granted without its result");
  a_copy_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en)
    mm_copy && leaves_done_r |-> (fl_r == '0))
  else $error("pip_perm_fred: a flag raised by min/max without an active element");
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_scan_en) !$isunknown(
      {go, head_valid, wait_r, ready_r, row.valid, arr.valid, hold_v_r, act_seen_r}
  ))
  else $error("pip_perm_fred: control unknown");
`endif

endmodule : pip_perm_fred
