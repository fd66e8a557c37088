// pip_sched_sb: scoreboard state of the scheduler, SB_DEPTH entries in a circular buffer.
//
// Allocation (i_acc) takes the tail entry in the IB handshake cycle; the entry's ranges are
// loaded one cycle later (i_load), with pointers at key(lo) and done clear. The write and
// ROLE_VS3 pointers count in order keys (pip_sched_pkg::f_key, the entry's key shift fg_k:
// a segment access goes through its field groups in (EG, field) order); key(w) = w for k = 0
// and for the other roles. Read progress (i_rprog: rd_ptr = key(word) + 1 for a valid in-order
// role and a word in range; a read progress with i_rprog_nosb names no entry and is ignored,
// also by the assertions), write progress (i_wprog: wr_ptr = key(word) + 1 for a word in
// range; last sets done) and retirement of the head (i_retire_valid) are registered: an event
// of cycle t is visible on the outputs in t+1.
// The age matrix o_older[j][i] (entry i is allocated and older than entry j) is kept as
// registers: a new entry's row is the set of allocated entries not retiring in that cycle,
// and a retiring entry's column is cleared. The state outputs are flop outputs; the "live"
// flags are already qualified by allocated and not done, so the hazard checks start at
// registers. The look-ahead outputs (o_*_nxt, o_w_*, o_r_*) give the state of the next cycle
// for the registered hazard answers: live flags and v0 flags as they will be registered, and
// per entry the pointer advance of this cycle (advance flag and progress key; the pointer
// becomes key + 1), combinational from this cycle's progress, retirement and load.
// Assertions check the progress contract and the hazard rules at every VRF read and write.
module pip_sched_sb
  import pip_cfg_pkg::*, pip_pkg::*, pip_sched_pkg::*;
(
    // Clock and reset
    input  logic                                                      i_clk,
    input  logic                                                      i_rst_n,
    // Allocation
    input  logic                                                      i_acc,
    output pip_sbid_t                                                 o_tail,
    output logic                                                      o_full,
    // Entry load, in the cycle after allocation
    input  logic                                                      i_load,
    input  pip_sbid_t                                                 i_load_sb,
    input  logic                                                      i_ld_wr_vld,
    input  pip_word_t                                                 i_ld_wr_lo,
    input  pip_word_t                                                 i_ld_wr_hi,
    // Order-key shift of the write and ROLE_VS3 ranges (one-hot; k = 0 but for segments)
    input  pip_fg_k_t                                                 i_ld_fg_k,
    input  logic       [  NROLES-1:0]                                 i_ld_rd_vld,
    input  logic       [  NROLES-1:0]                                 i_ld_rd_ord,
    input  logic       [  NROLES-1:0][VRF_WORD_W-1:0]                 i_ld_rd_lo,
    input  logic       [  NROLES-1:0][VRF_WORD_W-1:0]                 i_ld_rd_hi,
    input  logic                                                      i_ld_v0_rd,
    input  logic                                                      i_ld_v0_wr,
    // Progress
    input  pip_rprog_t                                                i_rprog         [ NRQ],
    input  logic                                                      i_rprog_nosb    [ NRQ],
    input  pip_wprog_t                                                i_wprog         [NWCH],
    // Retirement of the head entry
    input  logic                                                      i_retire_valid,
    input  pip_sbid_t                                                 i_retire_sb,
    // Status
    output pip_sbid_t                                                 o_head,
    output logic                                                      o_empty,
    // Registered state for the hazard checks
    output logic       [SB_DEPTH-1:0]                                 o_alloc,
    output logic       [SB_DEPTH-1:0][  SB_DEPTH-1:0]                 o_older,
    output logic       [SB_DEPTH-1:0]                                 o_wr_live,
    output logic       [SB_DEPTH-1:0][  VRF_WORD_W:0]                 o_wr_ptr,
    output logic       [SB_DEPTH-1:0][VRF_WORD_W-1:0]                 o_wr_lo,
    output logic       [SB_DEPTH-1:0][VRF_WORD_W-1:0]                 o_wr_hi,
    output logic       [SB_DEPTH-1:0][    NROLES-1:0]                 o_rd_live,
    output logic       [SB_DEPTH-1:0][    NROLES-1:0][  VRF_WORD_W:0] o_rd_ptr,
    output logic       [SB_DEPTH-1:0][VRF_WORD_W-1:0]                 o_vs3_lo,
    output logic       [SB_DEPTH-1:0][    NROLES-1:0][VRF_WORD_W-1:0] o_rd_hi,
    output pip_fg_k_t  [SB_DEPTH-1:0]                                 o_fg_k,
    output logic       [SB_DEPTH-1:0]                                 o_v0_rd,
    output logic       [SB_DEPTH-1:0]                                 o_v0_rd_live,
    output logic       [SB_DEPTH-1:0]                                 o_v0_wr_live,
    // Look-ahead: state of the next cycle (combinational from this cycle's events)
    output logic       [SB_DEPTH-1:0]                                 o_wr_live_nxt,
    output logic       [SB_DEPTH-1:0]                                 o_w_adv,
    output logic       [SB_DEPTH-1:0][VRF_WORD_W-1:0]                 o_w_key,
    output logic       [SB_DEPTH-1:0][    NROLES-1:0]                 o_rd_live_nxt,
    output logic       [SB_DEPTH-1:0][    NROLES-1:0]                 o_r_adv,
    output logic       [SB_DEPTH-1:0][    NROLES-1:0][VRF_WORD_W-1:0] o_r_key,
    output logic       [SB_DEPTH-1:0]                                 o_v0_rd_nxt,
    output logic       [SB_DEPTH-1:0]                                 o_v0_rd_live_nxt,
    output logic       [SB_DEPTH-1:0]                                 o_v0_wr_live_nxt
);

  localparam int unsigned W = VRF_WORD_W;
  localparam int unsigned CNT_W = SB_IDX_W + 1;

  // Read progress that names a scoreboard entry (the index reads of the LSU name none)
  logic [NRQ-1:0] rp_valid;

  always_comb begin
    for (int unsigned q = 0; q < NRQ; q++) rp_valid[q] = i_rprog[q].valid && !i_rprog_nosb[q];
  end

  if ((1 << SB_IDX_W) != SB_DEPTH || SB_DEPTH < 2) begin : gen_depth_check
    $error("pip_sched_sb: SB_DEPTH must be a power of two of at least 2");
  end

  // -----------------------------------------------------------------------------------------
  // State
  // -----------------------------------------------------------------------------------------
  // Control (reset)
  pip_sbid_t                                       head_r;
  pip_sbid_t                                       tail_r;
  logic      [   CNT_W-1:0]                        count_r;
  logic                                            full_r;
  logic                                            empty_r;
  logic      [SB_DEPTH-1:0]                        alloc_r;
  logic      [SB_DEPTH-1:0]                        done_r;
  logic      [SB_DEPTH-1:0][SB_DEPTH-1:0]          older_r;
  logic      [SB_DEPTH-1:0]                        wr_live_r;
  logic      [SB_DEPTH-1:0][  NROLES-1:0]          rd_live_r;
  logic      [SB_DEPTH-1:0]                        v0_rd_live_r;
  logic      [SB_DEPTH-1:0]                        v0_wr_live_r;
  // Entry contents (loaded with the entry, no reset)
  logic      [SB_DEPTH-1:0]                        wr_vld_r;
  logic      [SB_DEPTH-1:0][       W-1:0]          wr_lo_r;
  logic      [SB_DEPTH-1:0][       W-1:0]          wr_hi_r;
  logic      [SB_DEPTH-1:0][         W:0]          wr_ptr_r;
  logic      [SB_DEPTH-1:0][  NROLES-1:0]          rd_vld_r;
  logic      [SB_DEPTH-1:0][  NROLES-1:0]          rd_ord_r;
  logic      [SB_DEPTH-1:0][  NROLES-1:0][  W-1:0] rd_lo_r;
  logic      [SB_DEPTH-1:0][  NROLES-1:0][  W-1:0] rd_hi_r;
  logic      [SB_DEPTH-1:0][  NROLES-1:0][    W:0] rd_ptr_r;
  logic      [SB_DEPTH-1:0]                        v0_rd_r;
  pip_fg_k_t [SB_DEPTH-1:0]                        fg_k_r;

  // Next state
  pip_sbid_t                                       head_nxt;
  pip_sbid_t                                       tail_nxt;
  logic      [   CNT_W-1:0]                        count_nxt;
  logic      [SB_DEPTH-1:0]                        alloc_nxt;
  logic      [SB_DEPTH-1:0]                        done_nxt;
  logic      [SB_DEPTH-1:0][SB_DEPTH-1:0]          older_nxt;
  logic      [SB_DEPTH-1:0]                        wr_live_nxt;
  logic      [SB_DEPTH-1:0][  NROLES-1:0]          rd_live_nxt;
  logic      [SB_DEPTH-1:0]                        v0_rd_live_nxt;
  logic      [SB_DEPTH-1:0]                        v0_wr_live_nxt;
  logic      [SB_DEPTH-1:0][         W:0]          wr_ptr_nxt;
  logic      [SB_DEPTH-1:0]                        wr_ptr_en;
  logic      [SB_DEPTH-1:0][  NROLES-1:0][    W:0] rd_ptr_nxt;
  logic      [SB_DEPTH-1:0][  NROLES-1:0]          rd_ptr_en;

  // Decoded events
  logic      [SB_DEPTH-1:0]                        acc_oh;  // entry allocated in this cycle
  logic      [SB_DEPTH-1:0]                        ret_oh;  // entry retired in this cycle
  logic      [SB_DEPTH-1:0]                        ld_oh;  // entry loaded in this cycle
  logic      [SB_DEPTH-1:0][    NWCH-1:0]          w_any;  // any write progress for the entry
  logic      [SB_DEPTH-1:0][    NWCH-1:0]          w_hit;  // write progress with a VRF write
  logic      [SB_DEPTH-1:0][       W-1:0]          w_word;
  // The order key of the progress word: the pointer becomes key + 1
  logic      [SB_DEPTH-1:0][       W-1:0]          w_key;
  logic      [SB_DEPTH-1:0]                        w_last;
  logic      [SB_DEPTH-1:0]                        w_adv;
  logic      [SB_DEPTH-1:0][  NROLES-1:0][NRQ-1:0] r_hit;
  logic      [SB_DEPTH-1:0][  NROLES-1:0][  W-1:0] r_word;
  logic      [SB_DEPTH-1:0][  NROLES-1:0][  W-1:0] r_key;
  logic      [SB_DEPTH-1:0][  NROLES-1:0]          r_adv;

  // -----------------------------------------------------------------------------------------
  // Allocation, retirement, head and tail
  // -----------------------------------------------------------------------------------------
  always_comb begin
    acc_oh = '0;
    ret_oh = '0;
    ld_oh  = '0;
    acc_oh[tail_r]    = i_acc;
    ret_oh[head_r]    = i_retire_valid;
    ld_oh[i_load_sb]  = i_load;
  end

  always_comb begin
    tail_nxt  = tail_r + pip_sbid_t'(i_acc);
    head_nxt  = head_r + pip_sbid_t'(i_retire_valid);
    count_nxt = count_r + CNT_W'(i_acc) - CNT_W'(i_retire_valid);
    alloc_nxt = (alloc_r | acc_oh) & ~ret_oh;
  end

  // Age matrix: a new entry is younger than every entry that stays allocated; a retiring
  // entry leaves every row.
  always_comb begin
    for (int unsigned j = 0; j < SB_DEPTH; j++) begin
      if (acc_oh[j]) begin
        older_nxt[j] = alloc_r & ~ret_oh;
      end else begin
        older_nxt[j] = older_r[j] & ~ret_oh;
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Progress decode: per entry the write channel writing it, per entry and role the granted
  // read. At most one of each per cycle (asserted), so the selects are AND-OR trees.
  // -----------------------------------------------------------------------------------------
  // The key of the selected word is formed in the same AND-OR tree (channel select and the
  // entry's one-hot key shift), so the key costs no extra level after the select.
  always_comb begin
    for (int unsigned i = 0; i < SB_DEPTH; i++) begin
      w_any[i]  = '0;
      w_hit[i]  = '0;
      w_word[i] = '0;
      w_key[i]  = '0;
      w_last[i] = 1'b0;
      for (int unsigned c = 0; c < NWCH; c++) begin
        if (i_wprog[c].valid && i_wprog[c].sb_id == pip_sbid_t'(i)) begin
          w_any[i][c] = 1'b1;
          w_last[i]   = w_last[i] || i_wprog[c].last;
          if (i_wprog[c].we) begin
            w_hit[i][c] = 1'b1;
            w_word[i]   = w_word[i] | i_wprog[c].word;
            w_key[i]    = w_key[i] | f_key(i_wprog[c].word, fg_k_r[i]);
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < SB_DEPTH; i++) begin
      for (int unsigned r = 0; r < NROLES; r++) begin
        r_hit[i][r]  = '0;
        r_word[i][r] = '0;
        for (int unsigned q = 0; q < NRQ; q++) begin
          if (rp_valid[q] && i_rprog[q].sb_id == pip_sbid_t'(i) &&
              i_rprog[q].role == pip_role_e'(r)) begin
            r_hit[i][r][q] = 1'b1;
            r_word[i][r]   = r_word[i][r] | i_rprog[q].word;
          end
        end
        // Keys: only the ROLE_VS3 range (store data) can be a segment range
        r_key[i][r] = (r == 32'(ROLE_VS3)) ? f_key(r_word[i][r], fg_k_r[i]) : r_word[i][r];
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Pointers: loaded at key(lo), advanced to key(word) + 1 by progress inside the range
  // -----------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned i = 0; i < SB_DEPTH; i++) begin
      w_adv[i] = (|w_hit[i]) && wr_vld_r[i] && (w_word[i] >= wr_lo_r[i]) &&
                 (w_word[i] <= wr_hi_r[i]);
      wr_ptr_en[i] = ld_oh[i] || w_adv[i];
      wr_ptr_nxt[i] = ld_oh[i] ? {1'b0, f_key(i_ld_wr_lo, i_ld_fg_k)} : ({1'b0, w_key[i]} + 1'b1);
    end
  end

  // Out-of-order roles keep rd_ptr = rd_lo: their whole range blocks writers until done.
  always_comb begin
    for (int unsigned i = 0; i < SB_DEPTH; i++) begin
      for (int unsigned r = 0; r < NROLES; r++) begin
        r_adv[i][r] = (|r_hit[i][r]) && rd_vld_r[i][r] && rd_ord_r[i][r] &&
                      (r_word[i][r] >= rd_lo_r[i][r]) && (r_word[i][r] <= rd_hi_r[i][r]);
        rd_ptr_en[i][r] = ld_oh[i] || r_adv[i][r];
        if (ld_oh[i]) begin
          rd_ptr_nxt[i][r] = {
            1'b0, (r == 32'(ROLE_VS3)) ? f_key(i_ld_rd_lo[r], i_ld_fg_k) : i_ld_rd_lo[r]
          };
        end else begin
          rd_ptr_nxt[i][r] = {1'b0, r_key[i][r]} + 1'b1;
        end
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Done and live flags: set by the load, cleared by the last write progress (or retirement)
  // -----------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned i = 0; i < SB_DEPTH; i++) begin
      if (ld_oh[i]) begin
        done_nxt[i]       = 1'b0;
        wr_live_nxt[i]    = i_ld_wr_vld;
        rd_live_nxt[i]    = i_ld_rd_vld;
        v0_rd_live_nxt[i] = i_ld_v0_rd;
        v0_wr_live_nxt[i] = i_ld_v0_wr;
      end else begin
        done_nxt[i]       = done_r[i] || w_last[i];
        wr_live_nxt[i]    = wr_live_r[i] && !w_last[i] && !ret_oh[i];
        rd_live_nxt[i]    = rd_live_r[i] & {NROLES{!w_last[i] && !ret_oh[i]}};
        v0_rd_live_nxt[i] = v0_rd_live_r[i] && !w_last[i] && !ret_oh[i];
        v0_wr_live_nxt[i] = v0_wr_live_r[i] && !w_last[i] && !ret_oh[i];
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Registers
  // -----------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r       <= '0;
      tail_r       <= '0;
      count_r      <= '0;
      full_r       <= 1'b0;
      empty_r      <= 1'b1;
      alloc_r      <= '0;
      done_r       <= '0;
      older_r      <= '0;
      wr_live_r    <= '0;
      rd_live_r    <= '0;
      v0_rd_live_r <= '0;
      v0_wr_live_r <= '0;
    end else begin
      head_r       <= head_nxt;
      tail_r       <= tail_nxt;
      count_r      <= count_nxt;
      full_r       <= (count_nxt == CNT_W'(SB_DEPTH));
      empty_r      <= (count_nxt == '0);
      alloc_r      <= alloc_nxt;
      done_r       <= done_nxt;
      older_r      <= older_nxt;
      wr_live_r    <= wr_live_nxt;
      rd_live_r    <= rd_live_nxt;
      v0_rd_live_r <= v0_rd_live_nxt;
      v0_wr_live_r <= v0_wr_live_nxt;
    end
  end

  // Entry contents, loaded with the entry
  always_ff @(posedge i_clk) begin
    for (int unsigned i = 0; i < SB_DEPTH; i++) begin
      if (ld_oh[i]) begin
        wr_vld_r[i] <= i_ld_wr_vld;
        wr_lo_r[i]  <= i_ld_wr_lo;
        wr_hi_r[i]  <= i_ld_wr_hi;
        rd_vld_r[i] <= i_ld_rd_vld;
        rd_ord_r[i] <= i_ld_rd_ord;
        rd_lo_r[i]  <= i_ld_rd_lo;
        rd_hi_r[i]  <= i_ld_rd_hi;
        v0_rd_r[i]  <= i_ld_v0_rd;
        fg_k_r[i]   <= i_ld_fg_k;
      end
    end
  end

  // Progress pointers
  always_ff @(posedge i_clk) begin
    for (int unsigned i = 0; i < SB_DEPTH; i++) begin
      if (wr_ptr_en[i]) begin
        wr_ptr_r[i] <= wr_ptr_nxt[i];
      end
      for (int unsigned r = 0; r < NROLES; r++) begin
        if (rd_ptr_en[i][r]) begin
          rd_ptr_r[i][r] <= rd_ptr_nxt[i][r];
        end
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Outputs
  // -----------------------------------------------------------------------------------------
  assign o_tail    = tail_r;
  assign o_full    = full_r;
  assign o_head    = head_r;
  assign o_empty   = empty_r;
  assign o_alloc   = alloc_r;
  assign o_older   = older_r;
  assign o_wr_live = wr_live_r;
  assign o_wr_ptr  = wr_ptr_r;
  assign o_wr_lo   = wr_lo_r;
  assign o_wr_hi   = wr_hi_r;
  assign o_rd_live = rd_live_r;
  assign o_rd_ptr  = rd_ptr_r;
  assign o_rd_hi   = rd_hi_r;
  assign o_fg_k    = fg_k_r;

  always_comb begin
    for (int unsigned i = 0; i < SB_DEPTH; i++) o_vs3_lo[i] = rd_lo_r[i][ROLE_VS3];
  end
  assign o_v0_rd          = v0_rd_r;
  assign o_v0_rd_live     = v0_rd_live_r;
  assign o_v0_wr_live     = v0_wr_live_r;

  // Look-ahead. A pointer that advances becomes key + 1; a load sets it to key(lo), but a loaded
  // entry is never older than a requester of the next cycle (it was allocated in the previous
  // cycle, after every instruction that can request in the next one), so the load only enters
  // through the live flags, which the requester's age row masks.
  assign o_wr_live_nxt    = wr_live_nxt;
  assign o_w_adv          = w_adv;
  assign o_w_key          = w_key;
  assign o_rd_live_nxt    = rd_live_nxt;
  assign o_r_adv          = r_adv;
  assign o_r_key          = r_key;
  assign o_v0_rd_live_nxt = v0_rd_live_nxt;
  assign o_v0_wr_live_nxt = v0_wr_live_nxt;

  always_comb begin
    for (int unsigned i = 0; i < SB_DEPTH; i++) begin
      o_v0_rd_nxt[i] = ld_oh[i] ? i_ld_v0_rd : v0_rd_r[i];
    end
  end

`ifndef SYNTHESIS
  // -----------------------------------------------------------------------------------------
  // Hazard rules observed at the VRF: a granted read (i_rprog) or a write (i_wprog) of
  // instruction I must not overtake a live older entry E.
  // -----------------------------------------------------------------------------------------
  logic rd_rule_viol;  // RAW or v0-read rule broken by a read grant
  logic wr_rule_viol;  // RAW (v0), WAW, WAR or v0-write rule broken by a write

  // Word not yet passed: inside the range and its key at or above the pointer
  function automatic logic word_pending(logic [W-1:0] word, logic [W-1:0] key, logic [W:0] ptr,
                                        logic [W-1:0] lo, logic [W-1:0] hi);
    return (word >= lo) && (word <= hi) && ({1'b0, key} >= ptr);
  endfunction

  // A keyed pointer is key(lo) (nothing passed) or one above the key of a word of the range
  // (for k = 0: within [lo, hi + 1])
  function automatic logic ptr_ok(logic [W:0] ptr, logic [W-1:0] lo, logic [W-1:0] hi,
                                  pip_fg_k_t ksel);
    logic [W-1:0] last;
    last = f_key_word(W'(ptr - 1'b1), ksel);
    return (ptr == {1'b0, f_key(
        lo, ksel
    )}) || (ptr != '0 && ptr <= (W + 1)'(1 << W) && last >= lo && last <= hi);
  endfunction


  // Key of a word in role s of entry e
  function automatic logic [W-1:0] role_key(logic [W-1:0] word, pip_fg_k_t ksel, int unsigned s);
    return (s == 32'(ROLE_VS3)) ? f_key(word, ksel) : word;
  endfunction

  always_comb begin
    rd_rule_viol = 1'b0;
    for (int unsigned q = 0; q < NRQ; q++) begin
      if (rp_valid[q]) begin
        for (int unsigned e = 0; e < SB_DEPTH; e++) begin
          if (older_r[i_rprog[q].sb_id][e]) begin
            if (wr_live_r[e] && word_pending(
                    i_rprog[q].word,
                    f_key(
                        i_rprog[q].word, fg_k_r[e]
                    ),
                    wr_ptr_r[e],
                    wr_lo_r[e],
                    wr_hi_r[e]
                )) begin
              rd_rule_viol = 1'b1;
            end
            if (v0_rd_r[i_rprog[q].sb_id] && v0_wr_live_r[e]) begin
              rd_rule_viol = 1'b1;
            end
          end
        end
      end
    end
  end

  always_comb begin
    wr_rule_viol = 1'b0;
    for (int unsigned c = 0; c < NWCH; c++) begin
      if (i_wprog[c].valid && i_wprog[c].we) begin
        for (int unsigned e = 0; e < SB_DEPTH; e++) begin
          if (older_r[i_wprog[c].sb_id][e]) begin
            if (wr_live_r[e] && word_pending(
                    i_wprog[c].word,
                    f_key(
                        i_wprog[c].word, fg_k_r[e]
                    ),
                    wr_ptr_r[e],
                    wr_lo_r[e],
                    wr_hi_r[e]
                )) begin
              wr_rule_viol = 1'b1;
            end
            for (int unsigned s = 0; s < NROLES; s++) begin
              if (rd_live_r[e][s] && word_pending(
                      i_wprog[c].word,
                      role_key(
                          i_wprog[c].word, fg_k_r[e], s
                      ),
                      rd_ptr_r[e][s],
                      rd_lo_r[e][s],
                      rd_hi_r[e][s]
                  )) begin
                wr_rule_viol = 1'b1;
              end
            end
            if (i_wprog[c].word < W'(EGS_PER_REG) && v0_rd_live_r[e]) begin
              wr_rule_viol = 1'b1;
            end
            if (v0_rd_r[i_wprog[c].sb_id] && v0_wr_live_r[e]) begin
              wr_rule_viol = 1'b1;
            end
          end
        end
      end
    end
  end

  a_read_rules :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rd_rule_viol)
  else $error("pip_sched_sb: VRF read granted before an older writer wrote the word");
  a_write_rules :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !wr_rule_viol)
  else $error("pip_sched_sb: VRF write before an older reader or writer passed the word");

  // Allocation and retirement
  a_no_alloc_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_acc |-> (!full_r && !alloc_r[tail_r]))
  else $error("pip_sched_sb: allocation while full or into an allocated entry");
  a_retire_done_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_retire_valid |-> (i_retire_sb == head_r && alloc_r[head_r] && !ld_oh[head_r] &&
                        (done_r[head_r] || w_last[head_r])))
  else $error("pip_sched_sb: retirement of an entry that is not the done head");
  a_load_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> alloc_r[i_load_sb])
  else $error("pip_sched_sb: load of an entry that is not allocated");
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (int'(count_r) == $countones(
      alloc_r
  )) && (full_r == (count_r == CNT_W'(SB_DEPTH))) && (empty_r == (count_r == '0)))
  else $error("pip_sched_sb: entry count inconsistent");
  a_head_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !empty_r |-> (alloc_r[head_r] && older_r[head_r] == '0))
  else $error("pip_sched_sb: head entry not allocated or not the oldest");

  // Progress sources
  for (genvar q = 0; q < NRQ; q++) begin : gen_rprog_chk
    a_rprog_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rp_valid[q] |-> (alloc_r[i_rprog[q].sb_id] && !ld_oh[i_rprog[q].sb_id] &&
                            !done_r[i_rprog[q].sb_id]))
    else $error("pip_sched_sb: read progress for an entry not executing");
    a_rprog_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rp_valid[q] && r_adv[i_rprog[q].sb_id][i_rprog[q].role]) |->
        (({1'b0, r_key[i_rprog[q].sb_id][i_rprog[q].role]} + 1'b1) >=
         rd_ptr_r[i_rprog[q].sb_id][i_rprog[q].role]))
    else $error("pip_sched_sb: in-order read stream went back");
  end

  for (genvar c = 0; c < NWCH; c++) begin : gen_wprog_chk
    a_wprog_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wprog[c].valid |-> (alloc_r[i_wprog[c].sb_id] && !ld_oh[i_wprog[c].sb_id] &&
                            !done_r[i_wprog[c].sb_id]))
    else $error("pip_sched_sb: write progress for an entry not executing");
    a_wprog_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_wprog[c].valid && i_wprog[c].we) |->
        (wr_vld_r[i_wprog[c].sb_id] && i_wprog[c].word >= wr_lo_r[i_wprog[c].sb_id] &&
         i_wprog[c].word <= wr_hi_r[i_wprog[c].sb_id] &&
         ({1'b0, f_key(
        i_wprog[c].word, fg_k_r[i_wprog[c].sb_id]
    )} + 1'b1) >= wr_ptr_r[i_wprog[c].sb_id]))
    else $error("pip_sched_sb: write outside the destination range or out of order");
  end

  // Per entry: one-hot progress selects, pointer bounds, age matrix
  for (genvar i = 0; i < SB_DEPTH; i++) begin : gen_entry_chk
    a_wprog_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(w_any[i]))
    else $error("pip_sched_sb: two write progress reports for one entry");
    for (genvar r = 0; r < NROLES; r++) begin : gen_role
      a_rprog_onehot :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(r_hit[i][r]))
      else $error("pip_sched_sb: two read grants for one entry and role");
      if (r == ROLE_VS3) begin : gen_keyed
        a_rd_ptr_bounds :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          rd_live_r[i][r] |-> (rd_lo_r[i][r] <= rd_hi_r[i][r] && ptr_ok(
            rd_ptr_r[i][r], rd_lo_r[i][r], rd_hi_r[i][r], fg_k_r[i]
        )))
        else $error("pip_sched_sb: read pointer outside its range");
      end else begin : gen_plain
        a_rd_ptr_bounds :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          rd_live_r[i][r] |-> (rd_lo_r[i][r] <= rd_hi_r[i][r] &&
                               rd_ptr_r[i][r] >= {1'b0, rd_lo_r[i][r]} &&
                               rd_ptr_r[i][r] <= ({1'b0, rd_hi_r[i][r]} + 1'b1)))
        else $error("pip_sched_sb: read pointer outside its range");
      end
    end
    a_wr_ptr_bounds :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_live_r[i] |-> (wr_lo_r[i] <= wr_hi_r[i] && ptr_ok(
        wr_ptr_r[i], wr_lo_r[i], wr_hi_r[i], fg_k_r[i]
    )))
    else $error("pip_sched_sb: write pointer outside its range");
    a_fg_k_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (wr_live_r[i] || rd_live_r[i][ROLE_VS3]) |-> $onehot(
        fg_k_r[i]
    ))
    else $error("pip_sched_sb: order-key shift not one-hot");
    a_live_allocated :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (wr_live_r[i] || (|rd_live_r[i]) || v0_rd_live_r[i] || v0_wr_live_r[i]) |->
        (alloc_r[i] && !done_r[i]))
    else $error("pip_sched_sb: live range in a free or done entry");
    a_older_irreflexive :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !older_r[i][i])
    else $error("pip_sched_sb: entry older than itself");
    a_older_allocated :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((older_r[i] & ~alloc_r) == '0) && (alloc_r[i] || older_r[i] == '0))
    else $error("pip_sched_sb: age matrix names a free entry");
    for (genvar j = i + 1; j < SB_DEPTH; j++) begin : gen_pair
      a_older_antisymmetric :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !(older_r[i][j] && older_r[j][i]))
      else $error("pip_sched_sb: two entries older than each other");
    end
  end
`endif

endmodule
