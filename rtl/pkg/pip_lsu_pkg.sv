// pip_lsu_pkg: constants and types internal to the vector load-store unit (pip_lsu).
//
// The LSU instruction queue (LIQ) holds every memory instruction from its acceptance by the
// front end until its back end has finished it. Offsets inside an instruction's two-page window
// are counted in bytes from the start of its first page (WIN_W bits) or in beats of DLEN bits
// (BEAT_W bits). Specification: doc/units/lsu.rst.
package pip_lsu_pkg;

  import pip_cfg_pkg::*;
  import pip_pkg::*;
  import pip_lsu_seg_pkg::*;

  localparam int unsigned LIQ_DEPTH = IB_DEPTH;
  localparam int unsigned LIQ_W = $clog2(LIQ_DEPTH);
  localparam int unsigned LG_DB = $clog2(DLEN_BYTES);  // log2 of bytes per beat / EG
  localparam int unsigned WIN_W = PAGE_OFS_W + 1;  // byte offset in the two-page window
  localparam int unsigned BEAT_W = WIN_W - LG_DB;  // beat index in the two-page window
  localparam int unsigned BLK_BEATS = 16;  // beats of an aligned burst block
  localparam int unsigned IMG_W = VL_W + 3;  // byte offset in an instruction's image
  localparam int unsigned EG_W = $clog2(8 * EGS_PER_REG) + 1;  // EG index/count in a group
  localparam int unsigned RDB_W = $clog2(RDB_BEATS);
  localparam int unsigned RT_W = $clog2(RT_ENTRIES);
  localparam int unsigned WT_W = $clog2(WR_BURSTS);
  localparam int unsigned OUT_W = VL_W + 1;  // outstanding bursts of one instruction
  localparam int unsigned NTAGS = 2 * IB_DEPTH;
  localparam int unsigned ELEM_W = $clog2(VLEN);  // index of an element below VLEN (v0 bit)
  localparam int unsigned LS_W = $clog2(LG_DB + 1);  // log2 of a dense stride (0 .. log2 DB)
  localparam int unsigned LG_BLK = LG_DB + 4;  // log2 of the bytes of an aligned 16-beat block

  typedef logic [LIQ_W-1:0] liq_idx_t;
  typedef logic [LIQ_W:0] liq_ptr_t;  // index plus wrap bit
  typedef logic [RDB_W:0] rdb_ptr_t;  // slot plus wrap bit

  // Snapshot fields, written when the front end accepts the instruction.
  typedef struct packed {
    pip_tag_t         tag;
    logic             store;
    logic             vm;        // 1: unmasked
    logic             mask_acc;  // vlm.v / vsm.v (tail always agnostic)
    logic             fof;       // vle<eew>ff.v: a fault at element k > 0 trims vl to k
    logic             elem;      // element access (strided, indexed): one narrow transfer each
    logic             ix;        // indexed access: element addresses base + zext(index)
    logic [2:0]       nf;        // fields of a segment access minus one (0: one field)
    logic [4:0]       ix_reg;    // index register group (vs2)
    logic [1:0]       ix_eew;    // log2 index element bytes
    logic [XLEN-1:0]  stride;    // byte stride of a strided access (opb)
    logic [1:0]       eew;       // log2 element bytes
    logic [1:0]       priv;
    logic [XLEN-1:0]  base;
    pip_vl_t          vstart;
    pip_vl_t          evl;
    logic [IMG_W-1:0] ofs_s;     // (vstart * (nf + 1)) << eew
    logic [IMG_W-1:0] ofs_e;     // ((evl * (nf + 1)) << eew) - 1
    logic             empty;     // vstart >= evl: nothing accessed
  } lsu_snap_t;

  // Span fields, written by the span step.
  typedef struct packed {
    logic                  misal;      // base not aligned to the element size
    logic                  two_pages;  // the span touches a second page
    logic [VPN_W-1:0]      vpn0;       // first page of the span
    logic [PAGE_OFS_W-1:0] s_lo;       // first byte, offset in page 0
    logic [WIN_W-1:0]      e_rel;      // last byte, offset from the start of page 0
    logic                  lead;       // (base mod DB) + (ofs_s mod DB) >= DB
    logic [EG_W-1:0]       n_eg;       // EGs of the fetched span
  } lsu_span_t;

  // Translation of one page.
  typedef struct packed {
    logic [PPN_W-1:0] ppn;
    logic             ok;     // translated without fault
    logic             pf;     // page fault
    logic             af;     // access fault
    logic             idem;   // idempotent
    logic             cache;  // cacheable
  } lsu_page_t;

  // One element of an element access, a group of a dense walk (the elements [i, i + cnt)
  // of one aligned 16-beat block of an ok idempotent page), or a piece of a segment (its bytes
  // inside one aligned 16-beat block: cnt fields from va), from an element address generator
  // (pip_lsu_eag).
  typedef struct packed {
    pip_vl_t               i;       // element index (first element of a group)
    logic [XLEN-1:0]       va;      // virtual address
    logic [AXI_ADDR_W-1:0] pa;      // physical address (meaningless when misaligned or not ok)
    logic                  misal;   // not aligned to the element size (not translated)
    lsu_page_t             pg;      // translation of its page
    logic                  last;    // last element of the walk (in the group)
    logic                  grp;     // a group of a dense walk
    pip_vl_t               cnt;     // elements (1 for a single element); fields of a piece
    logic [3:0]            blen;    // beats of a group or a piece minus one (0: single element)
    logic                  seg;     // a piece of a segment (strided or indexed segment walk)
    logic                  sfirst;  // the segment's first piece
  } lsu_elem_t;

  // One element of an element store, from the element splitter to the write path.
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] pa;
    logic [1:0]            eew;
    logic                  active;  // written (one narrow transfer); inactive: no transfer
    logic                  last;    // last element of the store
    logic                  idem;
    logic                  cache;
    logic                  grp;     // group of a dense store: one burst of blen + 1 beats
    logic [3:0]            blen;
  } lsu_ewr_t;

  // Errored read beat or element read of a load, offered to the load error check
  // (pip_lsu_lerr): a span beat by its window beat index; an element read, or a group slot of
  // a dense load, by its body elements i .. ilast and the physical address of element i
  // (element i + m at pa + (m << ls), all in pa's beat).
  typedef struct packed {
    liq_idx_t              idx;
    logic                  elem;   // element read or group slot (i, ilast, pa, ls); else a
                                   // span beat (r)
    logic [BEAT_W-1:0]     r;      // beat index in the two-page window
    pip_vl_t               i;      // first element index
    pip_vl_t               ilast;  // last element index (i for one element)
    pip_vl_t               vl;     // issued vl of the load
    logic [AXI_ADDR_W-1:0] pa;     // physical address of element i
    logic [LS_W-1:0]       ls;     // log2 of the byte distance of consecutive elements
    logic [1:0]            resp;
  } lsu_lcand_t;

  // Bus-error event inside the LSU: the instruction is named by its LIQ entry; pip_lsu_res
  // adds its PC from the PC table.
  typedef struct packed {
    logic                  valid;
    logic [AXI_ADDR_W-1:0] addr;
    logic [1:0]            resp;
    logic                  write;
    liq_idx_t              idx;
  } lsu_berr_t;

  // Requesters of the translation port besides the page walk of span accesses
  localparam int unsigned NXW = 3;
  localparam int unsigned XW_CHK = 0;  // check walk (before commit)
  localparam int unsigned XW_LD = 1;  // load access walk (AR generator)
  localparam int unsigned XW_ST = 2;  // store access walk (element store path)

  // Index walk of one indexed access: the index reader (pip_lsu_ixr) reads the index EGs of the
  // elements [first, fin) from register group ix_reg.
  typedef struct packed {
    liq_idx_t   idx;
    logic [4:0] ix_reg;
    logic [1:0] ix_eew;
    pip_vl_t    first;
    pip_vl_t    fin;     // end element (exclusive)
  } lsu_ixw_t;

  // Walker to index reader: start a walk (only while ready), stop it, take the shown index.
  typedef struct packed {
    logic     start;
    logic     stop;
    logic     take;
    lsu_ixw_t walk;
  } lsu_ixreq_t;

  // Index reader to walker: a walk may start; the next index of this walker's walk.
  typedef struct packed {
    logic            ready;
    logic            valid;
    logic [XLEN-1:0] index;
  } lsu_ixrsp_t;

  // Store burst descriptor for the W path.
  typedef struct packed {
    liq_idx_t                    idx;
    logic [WT_W-1:0]             wt;        // write-table entry of a burst or element write
    logic [PAGE_OFS_W-LG_DB-1:0] beat0;     // page-offset beat index of its AWADDR
    logic [3:0]                  len;       // beats - 1
    logic                        skip;      // page not accessed: drop the beats
    logic                        nobeat;    // instruction without beats (carries only last_ins)
    logic                        last_ins;  // last descriptor of the instruction
  } lsu_wdesc_t;

  // x * (nf + 1) for the field count of a segment access: a shift-and-add of at most four
  // terms (no multiplier).
  function automatic logic [IMG_W-1:0] nf_mul(logic [IMG_W-1:0] x, logic [2:0] nf);
    logic [IMG_W-1:0] r;
    r = x;
    if (nf[0]) r = r + x;
    if (nf[1]) r = r + (x << 1);
    if (nf[2]) r = r + (x << 2);
    return r;
  endfunction

  // floor(q / (nf + 1)) for q < 4096 (segments in the bytes left on a page): shifts for the
  // power-of-two field counts, a multiplication by a constant reciprocal for 3, 5, 6 and 7
  // (exact for every q below 4104). No divider.
  function automatic logic [PAGE_OFS_W:0] nf_div(logic [PAGE_OFS_W:0] q, logic [2:0] nf);
    /* verilator lint_off UNUSEDSIGNAL */  // the product's top bits are zero for q < 4104
    logic [PAGE_OFS_W+14:0] p;
    /* verilator lint_on UNUSEDSIGNAL */
    p = '0;
    case (nf)
      3'd0: return q;
      3'd1: return q >> 1;
      3'd2: p = ((PAGE_OFS_W + 15)'(q) * (PAGE_OFS_W + 15)'(2731)) >> 13;
      3'd3: return q >> 2;
      3'd4: p = ((PAGE_OFS_W + 15)'(q) * (PAGE_OFS_W + 15)'(3277)) >> 14;
      3'd5: p = ((PAGE_OFS_W + 15)'(q >> 1) * (PAGE_OFS_W + 15)'(2731)) >> 13;
      3'd6: p = ((PAGE_OFS_W + 15)'(q) * (PAGE_OFS_W + 15)'(2341)) >> 14;
      default: return q >> 3;
    endcase
    return p[PAGE_OFS_W:0];
  endfunction

  // Dense stride class of a strided walk: stride = 2^ls with eew <= ls <= log2 DB and a base
  // aligned to the element size. Returns valid and ls.
  typedef struct packed {
    logic            dense;
    logic [LS_W-1:0] ls;
  } lsu_dense_t;

  function automatic lsu_dense_t dense_ls(logic ix, logic [XLEN-1:0] stride, logic [1:0] eew,
                                          logic [2:0] base_lo);
    lsu_dense_t r;
    r = '0;
    for (int unsigned l = 0; l <= LG_DB; l++) begin
      if ((stride == XLEN'(1) << l) && (l >= 32'(eew))) begin
        r.dense = 1'b1;
        r.ls    = LS_W'(l);
      end
    end
    if (ix || ((base_lo & 3'((1 << eew) - 1)) != '0)) r.dense = 1'b0;
    return r;
  endfunction

  // Compaction of a dense group beat rotated to its first element: element m of the beat
  // (bytes (m << ls) + b) moves to bytes (m << eew) + b. A fixed byte selection per (eew, ls).
  function automatic logic [DLEN-1:0] dense_compact(logic [DLEN-1:0] d, logic [1:0] eew,
                                                    logic [LS_W-1:0] ls);
    logic [DLEN-1:0] r;
    r = '0;
    for (int unsigned e = 0; e < 4; e++) begin
      for (int unsigned l = e; l <= LG_DB; l++) begin
        if ((32'(eew) == e) && (32'(ls) == l)) begin
          for (int unsigned x = 0; x < DLEN_BYTES; x++) begin
            if ((((x >> e) << l) + (x & ((1 << e) - 1))) < DLEN_BYTES) begin
              r[8*x+:8] = d[8*(((x>>e)<<l)+(x&((1<<e)-1)))+:8];
            end
          end
        end
      end
    end
    return r;
  endfunction

  // Expansion for a dense group beat of a store, the inverse of dense_compact: bytes
  // (m << eew) + b move to bytes (m << ls) + b.
  function automatic logic [DLEN-1:0] dense_expand(logic [DLEN-1:0] d, logic [1:0] eew,
                                                   logic [LS_W-1:0] ls);
    logic [DLEN-1:0] r;
    r = '0;
    for (int unsigned e = 0; e < 4; e++) begin
      for (int unsigned l = e; l <= LG_DB; l++) begin
        if ((32'(eew) == e) && (32'(ls) == l)) begin
          for (int unsigned x = 0; x < DLEN_BYTES; x++) begin
            if ((((x >> e) << l) + (x & ((1 << e) - 1))) < DLEN_BYTES) begin
              r[8*(((x>>e)<<l)+(x&((1<<e)-1)))+:8] = d[8*x+:8];
            end
          end
        end
      end
    end
    return r;
  endfunction

  // Age distance of pointer a from pointer b in the LIQ (0 .. LIQ_DEPTH).
  function automatic liq_ptr_t liq_dist(liq_ptr_t a, liq_ptr_t b);
    return a - b;
  endfunction

  // A kill of tag k kills the uncommitted tag x when x is k or younger. Every uncommitted tag
  // and k lie within IB_DEPTH tags of each other (k is uncommitted or the next dispatch tag),
  // so x is at or younger than k exactly when (x - k) mod 2*IB_DEPTH < IB_DEPTH: the sign bit
  // of the tag difference. The next commit tag is not needed, so a commit of the same cycle is
  // not on this path (the committed entry is older than k).
  function automatic logic tag_killed(pip_tag_t x, pip_tag_t k);
    pip_tag_t d;
    d = x - k;
    return !d[IB_TAG_W-1];
  endfunction

  // AxCACHE from the page attributes (doc/integration.rst, "AXI4 attributes").
  function automatic logic [3:0] axcache(logic idem, logic cache);
    if (!idem) return 4'b0000;
    else if (cache) return 4'b1111;
    else return 4'b0011;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Segment block layout (LSU specification, "Segment accesses", "Block layout"): the
  // constant tables are built at elaboration in pip_lsu_seg_pkg; the functions below index
  // them with signals.
  // ---------------------------------------------------------------------------------------
  // Rotation in bytes of image EG p of a block
  function automatic logic [LG_DB-1:0] seg_rot(logic [2:0] p, logic [2:0] nf, logic [1:0] e);
    return SEG_ROT_TAB[{p, nf, e}*LG_DB+:LG_DB];
  endfunction

  // Row (field) of every bank byte for image EG p of a block, after its rotation: the field
  // of image byte x is ((p * M) mod NF + (x >> e) mod NF) mod NF (one compare and subtract).
  function automatic logic [DLEN_BYTES*3-1:0] seg_rows(logic [2:0] p, logic [2:0] nf,
                                                       logic [1:0] e);
    logic [             2:0] cp;
    logic [             3:0] t;
    logic [DLEN_BYTES*3-1:0] tv;
    logic [DLEN_BYTES*6-1:0] tt;
    cp = SEG_CP_TAB[{p, nf, e}*3+:3];
    for (int unsigned x = 0; x < DLEN_BYTES; x++) begin
      t = {1'b0, cp} + {1'b0, SEG_XM_TAB[((x<<5)+32'({nf, e}))*3+:3]};
      if (t > {1'b0, nf}) t = t - {1'b0, nf} - 1'b1;
      tv[x*3+:3] = t[2:0];
    end
    tt = {tv, tv};
    return tt[(DLEN_BYTES-32'(seg_rot(p, nf, e)))*3+:DLEN_BYTES*3];
  endfunction

endpackage : pip_lsu_pkg
