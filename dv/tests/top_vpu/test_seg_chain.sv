// test_seg_chain: chaining per segment field group at the top level (scheduler specification,
// "Segment accesses": order keys; LSU specification, "Segment accesses", "Scoreboard and
// chaining"), on the fixed 40-cycle memory of test_bench. For each shape (NF, EMUL) of
// (4, 2), (2, 4) and (8, 1) at SEW = EEW = 32, vl = VLMAX, unmasked, and each field group f,
// one iteration: a segment load of NF field groups, then one consumer vadd.vx of field group f
// (vs2 = vd + f * EMUL). Iterations alternate two register sets (loads into v0 or v8,
// consumers into v16 or v24), so no consumer waits for an earlier iteration (WAR of register
// reuse). Per iteration, with w the word of EG 0 of field group f, measured as bench_chain
// measures it (writeback and VRF read-request probes of the scoreboard):
// - the dependent start: cycles from the load's VRF write of w to the consumer's first
//   operand read request of w; the largest over all iterations must be at most 3 (the
//   architecture's bound, "Targets");
// - a counter of early starts: iterations whose consumer's first read request of w comes
//   before the load's last VRF write. Every iteration whose load writes w more than 3 cycles
//   before its last write must count (a consumer that waits for the whole load never does).
// +seg_kind=unit (default, vlseg<nf>e32.v), strided (vlsseg<nf>e32.v, stride NF * 4 + DLEN/8
// bytes: segments cross beats) or indexed (vluxseg<nf>ei32.v, offsets i * 2^ceil(log2(NF * 4))
// from vid.v and vsll.vi into v28). A kind whose decoder class is not in the built set
// (CLS_BUILT) resolves as an illegal instruction: the test fails with that reason.
// The linter's usage analysis does not follow class members that are read or written through
// object handles: its unused/undriven warnings are waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_seg_chain extends test_bench;
  localparam int unsigned NSHAPE = 3;
  localparam int unsigned IX_REG = 28;  // index group of indexed segments (EMUL <= 4)
  localparam int unsigned BOUND = 3;  // dependent start bound (architecture, "Targets")

  function new();
    super.new();
    name = "seg_chain";
  endfunction

  virtual function string prepare();
    e.init_data();
    return "";
  endfunction

  // The decoder class of the kind, and whether it is built.
  static function bit built(string kind);
    case (kind)
      "strided": return pip_pkg::CLS_BUILT[pip_pkg::CLS_SEG_STRIDED];
      "indexed": return pip_pkg::CLS_BUILT[pip_pkg::CLS_SEG_INDEXED];
      default:   return pip_pkg::CLS_BUILT[pip_pkg::CLS_SEGMENT];
    endcase
  endfunction

  // Segment load of nf fields of EEW 32 into vd.
  static function logic [31:0] seg_load(string kind, int unsigned nf, int unsigned vd);
    logic [31:0] i;
    case (kind)
      "strided":
      i = host_isa::mem_mop(0, pip_isa_pkg::MOP_STRIDED, 1, 11, 10, pip_isa_pkg::MW_E32, int'(vd));
      "indexed":
      i = host_isa::mem_mop(0, pip_isa_pkg::MOP_IDX_UNORD, 1, IX_REG, 10, pip_isa_pkg::MW_E32,
                            int'(vd));
      default:
      i = host_isa::mem(0, 0, 1, pip_isa_pkg::UMOP_UNIT, 10, pip_isa_pkg::MW_E32, int'(vd));
    endcase
    i[31:29] = 3'(nf - 1);
    return i;
  endfunction

  virtual task body();
    int unsigned nfs[NSHAPE] = '{4, 2, 8};
    int lmuls[NSHAPE] = '{1, 2, 0};
    host_seq s = new();
    sb_ent v[$];
    int unsigned n_it = 0;
    int unsigned n_early = 0;
    int unsigned n_need = 0;
    int lat_max = -1;
    string kind;
    if (!$value$plusargs("seg_kind=%s", kind)) kind = "unit";
    if (kind != "unit" && kind != "strided" && kind != "indexed") begin
      add_fail({"unknown +seg_kind=", kind});
      return;
    end
    if (!built(kind)) begin
      add_fail($sformatf(
               {
                 "%s segment loads are not in the decoder's built set (CLS_BUILT): ",
                 "they resolve as illegal instructions, nothing to measure"
               },
               kind
               ));
      return;
    end
    load_registers();
    e.sb.keep_done = 1;
    for (int unsigned sh = 0; sh < NSHAPE; sh++) begin
      int unsigned nf = nfs[sh];
      logic [2:0] vlmul = host_isa::lmul_enc(lmuls[sh]);
      int unsigned g = host_isa::group_regs(lmuls[sh]);
      int unsigned vl = host_isa::vlmax(pip_isa_pkg::SEW_32, vlmul);
      longint unsigned sb = 4 * longint'(nf);
      int unsigned sh_l2 = $clog2(4 * nf);
      if (kind == "indexed") begin
        // v28 = i << sh_l2: segment i at base + i * 2^ceil(log2(NF * 4)) (distinct, ascending)
        void'(s.add_vec(
            "vid.v",
            host_isa::opv(
                6'b010100, pip_isa_pkg::F3_OPMVV, 1, 0, int'(5'b10001), IX_REG
            ),
            0,
            pip_isa_pkg::SEW_32,
            vlmul,
            vl
        ));
        void'(s.add_vec(
            "vsll.vi",
            host_isa::opv(
                6'b100101, pip_isa_pkg::F3_OPIVI, 1, IX_REG, int'(sh_l2), IX_REG
            ),
            0,
            pip_isa_pkg::SEW_32,
            vlmul,
            vl
        ));
      end
      for (int unsigned f = 0; f < nf; f++) begin
        int unsigned ld = (n_it % 2 == 0) ? 0 : 8;
        int unsigned cd = (n_it % 2 == 0) ? 16 : 24;
        int unsigned slot = n_it % 4;
        host_item it = s.add_vec(
            $sformatf(
                "%s%0de32",
                (kind == "strided") ? "vlsseg" : ((kind == "indexed") ? "vluxseg" : "vlseg"),
                nf
            ),
            seg_load(
                kind, nf, ld
            ),
            cfg.data_base + 64'h2000 * longint'(slot),
            pip_isa_pkg::SEW_32,
            vlmul,
            vl
        );
        if (kind == "strided") it.disp.opb = sb + longint'(pip_pkg::DLEN_BYTES);
        void'(s.add_vec(
            "vadd.vx",
            host_isa::opv(
                pip_isa_pkg::F6_VADD, pip_isa_pkg::F3_OPIVX, 1, int'(ld + f * g), 11, int'(cd)
            ),
            64'd5,
            pip_isa_pkg::SEW_32,
            vlmul,
            vl
        ));
        n_it++;
      end
    end
    e.host.load(s);
    e.wait_idle();
    foreach (e.sb.done[i]) v.push_back(e.sb.done[i]);
    if (v.size() != 2 * n_it + ((kind == "indexed") ? 2 * NSHAPE : 0)) begin
      add_fail($sformatf("%0d records for %0d iterations", v.size(), n_it));
      return;
    end
    begin
      int unsigned k = 0;
      int unsigned it_no = 0;
      for (int unsigned sh = 0; sh < NSHAPE; sh++) begin
        int unsigned g = host_isa::group_regs(lmuls[sh]);
        if (kind == "indexed") k += 2;
        for (int unsigned f = 0; f < nfs[sh]; f++) begin
          sb_ent l = v[k];
          sb_ent a = v[k+1];
          int w = (int'(l.disp.insn[11:7]) + int'(f * g)) * pip_pkg::EGS_PER_REG;
          longint unsigned last_wr = 0;
          int lat;
          k += 2;
          it_no++;
          foreach (l.wr_cyc[x]) if (l.wr_cyc[x] > last_wr) last_wr = l.wr_cyc[x];
          if (!l.wr_cyc.exists(w) || !a.first_rd.exists(w)) begin
            add_fail(
                $sformatf(
                "NF %0d field %0d: no load write or no consumer read of word %0d", nfs[sh], f, w));
            continue;
          end
          lat = int'(a.first_rd[w]) - int'(l.wr_cyc[w]);
          if (last_wr > l.wr_cyc[w] + longint'(BOUND)) begin
            n_need++;
            if (a.first_rd[w] < last_wr) n_early++;
          end
          tb_log::info($sformatf(
                       {
                         "seg_chain %s NF %0d EMUL %0d field %0d: word %0d written in %0d, load's ",
                         "last write %0d, consumer issued %0d, first read request %0d: %0d cycles"
                       },
                       kind,
                       nfs[sh],
                       g,
                       f,
                       w,
                       l.wr_cyc[w],
                       last_wr,
                       a.alloc_cyc,
                       a.first_rd[w],
                       lat
                       ));
          if (lat > lat_max) lat_max = lat;
        end
      end
    end
    $display("SEGCHAIN %s early starts %0d of %0d, dependent start at most %0d cycles", kind,
             n_early, n_need, lat_max);
    if (n_need == 0) add_fail("no iteration whose field word precedes the load's last write");
    if (n_early != n_need) begin
      add_fail($sformatf(
               "%0d of %0d consumers started before their segment load's last write: %s",
               n_early,
               n_need,
               "a consumer waited for the whole load"
               ));
    end
    if (lat_max > int'(BOUND)) begin
      add_fail($sformatf(
               "dependent start %0d cycles after the field group's write (bound 3)", lat_max));
    end
  endtask
endclass : test_seg_chain
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
