// pip_lsu_seg_pkg: constant tables of the segment block layout of the load-store unit.
//
// Segment block layout (LSU specification, "Segment accesses", "Block layout"). A block of
// NF image EGs is NF * M slots of EEW bytes (M = DB >> e); slot s is field s mod NF of
// segment s / NF. The (de)interleaver stores slot s in row s mod NF at bank slot
// (s + s / L) mod M, L = NF * M / gcd(NF, M): image EG p enters rotated up by
// seg_rot(p) = floor(p * gcd / NF) slots, each slot into the row of its field; field f is
// row f rotated down by f slots and then gathered by the permutation
// pi(m) = (m * NF + floor(m * gcd / M)) mod M. Every function of this package runs at
// elaboration only: it builds a constant table (SEG_*_TAB) or a fixed byte selection
// (seg_pi_src, used in generate blocks of pip_lsu_sdi and pip_lsu_sil). The RTL indexes the
// tables with its signals through seg_rot and seg_rows of pip_lsu_pkg.
package pip_lsu_seg_pkg;

  import pip_cfg_pkg::*;
  import pip_pkg::*;

  localparam int unsigned SEG_LG_DB = $clog2(DLEN_BYTES);  // log2 of bytes per beat / EG

  localparam int unsigned SEG_IX_W = 8;  // table index {position, nf, eew}

  function automatic int unsigned seg_gcd(int unsigned a, int unsigned b);
    int unsigned x;
    int unsigned y;
    int unsigned t;
    x = a;
    y = b;
    while (y != 0) begin
      t = x % y;
      x = y;
      y = t;
    end
    return x;
  endfunction

  // pi(m) for NF = nf1 fields and M = ms slots per EG
  function automatic int unsigned seg_pi(int unsigned m, int unsigned nf1, int unsigned ms);
    return (m * nf1 + (m * seg_gcd(nf1, ms)) / ms) % ms;
  endfunction

  // Source byte of gathered byte o under pi (field read) or its inverse (field write), for
  // nf = fields - 1 (1 .. 7) and e = log2 EEW.
  function automatic int unsigned seg_pi_src(int unsigned o, int unsigned nf, int unsigned e,
                                             bit inv);
    int unsigned ms;
    int unsigned k;
    ms = DLEN_BYTES >> e;
    k  = o >> e;
    if (inv) begin
      for (int unsigned m = 0; m < ms; m++) begin
        if (seg_pi(m, nf + 1, ms) == k) return (m << e) + (o & ((1 << e) - 1));
      end
      return 0;
    end
    return (seg_pi(k, nf + 1, ms) << e) + (o & ((1 << e) - 1));
  endfunction

  // Per {p, nf, e}: field of slot 0 of image EG p ((p * M) mod NF) and the rotation of image
  // EG p in bytes (seg_rot(p) << e).
  function automatic logic [(1<<SEG_IX_W)*3-1:0] seg_cp_table();
    logic [(1<<SEG_IX_W)*3-1:0] t;
    t = '0;
    for (int unsigned p = 0; p < 8; p++) begin
      for (int unsigned nf = 1; nf < 8; nf++) begin
        for (int unsigned e = 0; e < 4; e++) begin
          t[((p<<5)+(nf<<2)+e)*3+:3] = 3'((p * (DLEN_BYTES >> e)) % (nf + 1));
        end
      end
    end
    return t;
  endfunction

  function automatic logic [(1<<SEG_IX_W)*SEG_LG_DB-1:0] seg_rot_table();
    logic        [(1<<SEG_IX_W)*SEG_LG_DB-1:0] t;
    int unsigned                               ms;
    t = '0;
    for (int unsigned p = 0; p < 8; p++) begin
      for (int unsigned nf = 1; nf < 8; nf++) begin
        for (int unsigned e = 0; e < 4; e++) begin
          ms = DLEN_BYTES >> e;
          t[((p<<5)+(nf<<2)+e)*SEG_LG_DB+:SEG_LG_DB] =
              SEG_LG_DB'(((p * seg_gcd(nf + 1, ms)) / (nf + 1)) << e);
        end
      end
    end
    return t;
  endfunction

  // Per byte x of an EG and {nf, e}: (x >> e) mod NF
  function automatic logic [DLEN_BYTES*32*3-1:0] seg_xm_table();
    logic [DLEN_BYTES*32*3-1:0] t;
    t = '0;
    for (int unsigned x = 0; x < DLEN_BYTES; x++) begin
      for (int unsigned nf = 1; nf < 8; nf++) begin
        for (int unsigned e = 0; e < 4; e++) begin
          t[((x<<5)+(nf<<2)+e)*3+:3] = 3'((x >> e) % (nf + 1));
        end
      end
    end
    return t;
  endfunction

  localparam logic [(1<<SEG_IX_W)*3-1:0] SEG_CP_TAB = seg_cp_table();
  localparam logic [(1<<SEG_IX_W)*SEG_LG_DB-1:0] SEG_ROT_TAB = seg_rot_table();
  localparam logic [DLEN_BYTES*32*3-1:0] SEG_XM_TAB = seg_xm_table();


endpackage : pip_lsu_seg_pkg
