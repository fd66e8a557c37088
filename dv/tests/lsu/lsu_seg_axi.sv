// lsu_seg_axi: transfer-shape checks of strided and indexed segment accesses for lsu_axi (LSU
// specification, "Segment accesses", "Strided and indexed segments", "Transfers"): a piece (the
// bytes of one segment in one aligned 16-beat block, lsu_ent) is one INCR burst at its first
// beat (AxADDR = the beat-aligned physical address of its first byte), AxLEN = its beats - 1,
// AxSIZE = log2(DLEN/8), whatever the page kind; a segment inside one aligned beat is therefore
// one single-beat transfer carrying all its fields (the architecture's rule, "Vector LSU"), and
// a segment crossing beats one burst per block it touches. Every read of such a load is the
// burst of the next piece of its load access walk (lsu_axi); every write of such a store the
// burst of its next active piece in element order. Each W beat of a piece strobes exactly the piece's bytes
// in that beat, carries their data (the model's source registers before the store: byte o of a
// segment is byte o mod EEW of element i of field group o / EEW) and WLAST on the last beat.
// Counts (static): piece reads and writes, W beats checked, pieces of segments crossing beats
// or blocks.
class lsu_seg_axi;
  localparam longint unsigned DB = longint'(pip_pkg::DLEN_BYTES);
  localparam int unsigned LG_DB = $clog2(pip_pkg::DLEN_BYTES);

  static int unsigned n_rd;  // piece reads (AR)
  static int unsigned n_wr;  // piece writes (AW)
  static int unsigned n_wbeat;  // W beats checked
  static int unsigned n_multi;  // piece transfers of more than one beat
  static int unsigned n_dev;  // piece transfers on device pages

  static function void reset();
    n_rd = 0;
    n_wr = 0;
    n_wbeat = 0;
    n_multi = 0;
    n_dev = 0;
  endfunction

  // The transfer (a, len, size) is piece p's burst.
  static function bit piece_xfer(lsu_ent x, int unsigned p, longint unsigned a, int unsigned len,
                                 int unsigned size);
    return a == (x.el_pa[p] & ~(DB - 1)) && len == x.pc_blen(p) && size == LG_DB;
  endfunction

  static function string piece_str(lsu_ent x, int unsigned p);
    return $sformatf(
        "%0d bytes at %h (offset %0d of the segment): burst %h len %0d size %0d",
        x.el_nb[p],
        x.el_pa[p],
        x.el_so[p],
        x.el_pa[p] & ~(DB - 1),
        x.pc_blen(
            p
        ),
        LG_DB
    );
  endfunction

  static function void count(lsu_ent x, int unsigned p, bit wr);
    if (wr) n_wr++;
    else n_rd++;
    if (x.pc_blen(p) != 0) n_multi++;
    if (!x.el_idem[p]) n_dev++;
  endfunction

  // W beat bi of the write (addr, n_beats beats) that took piece p of store x (p < 0: none).
  static function void piece_beat(
      lsu_ctx ctx, lsu_ent x, int p, longint unsigned addr, int unsigned n_beats, int unsigned bi,
      logic [pip_cfg_pkg::AXI_DATA_W-1:0] data, logic [pip_pkg::AXI_STRB_W-1:0] strb, bit last);
    longint unsigned b0 = (addr & ~(DB - 1)) + longint'(bi) * DB;
    logic [pip_pkg::AXI_STRB_W-1:0] exp_strb = '0;
    bit bad = last != (bi + 1 == n_beats);
    int unsigned seg;
    x.n_xbeats++;
    n_wbeat++;
    ctx.n_nw_checked++;
    if (p < 0) begin
      tb_log::error($sformatf("lsu: W beat %0d of %s's write %h takes no piece", bi, x.name(), addr
                    ));
      return;
    end
    seg = x.seg_of(p);
    for (int unsigned o = 0; o < x.el_nb[p]; o++) begin
      longint unsigned a = x.el_pa[p] + longint'(o);
      int unsigned ofs;
      if ((a & ~(DB - 1)) != b0) continue;
      ofs = int'(a & (DB - 1));
      exp_strb[ofs] = 1'b1;
      if (data[8*ofs+:8] !== x.seg_byte(seg, x.el_so[p] + o)) bad = 1;
    end
    if (strb != exp_strb) bad = 1;
    if (bad) begin
      tb_log::error($sformatf(
                    {
                      "lsu: W beat %0d of %s's write %h (%0d beats): WSTRB %h WLAST %0d data %h; ",
                      "%s %0d%s"
                    },
                    bi,
                    x.name(),
                    addr,
                    n_beats,
                    strb,
                    last,
                    data,
                    "expected the bytes of its piece of segment",
                    seg,
                    $sformatf(
                        " in the beat: WSTRB %h", exp_strb
                    )
                    ));
    end
    if (bi + 1 == n_beats) begin
      x.el_cov[p] = 1;
      x.el_rsv[p] = 0;
    end
  endfunction
endclass : lsu_seg_axi
