pip_dec: decoder
================

``pip_dec`` decodes every vector instruction the IB sends it into a ``pip_dec_t`` record:
unit, operation, operands and their shapes, effective vl, and legality under the RISC-V "V"
Vector Extension 1.0 with the snapshot of the instruction. It is a two-stage pipeline taking one
instruction per cycle; it holds no other state. The reference model's shape function mirrors
the encodings below, and the decoder tests compare the two record by record.

Files (``rtl/dec/dec.f``, in compile order): ``pip_dec_valu.sv``, ``pip_dec_mul.sv``,
``pip_dec_fp.sv``, ``pip_dec_perm.sv``, ``pip_dec_mem.sv`` (one combinational decoder per unit
class, each recognizing the encodings of its unit), ``pip_dec_chk.sv`` (shapes, legality,
evl), ``pip_dec.sv`` (the unit: two pipeline stages, kill).

Ports
-----

Clock ``i_clk``, reset ``i_rst_n``.

============== ===== ============ =================================================
port           dir   type         meaning
============== ===== ============ =================================================
i_valid        in    logic        an instruction enters (no ready: always accepted)
i_tag          in    pip_tag_t    its IB tag
i_disp         in    pip_disp_t   instruction bits and snapshot
i_kill_valid   in    logic        kill broadcast of the IB
i_kill_tag     in    pip_tag_t    this tag and every younger one are dead
o_valid        out   logic        a record leaves (registered)
o_tag          out   pip_tag_t    its tag (registered)
o_dec          out   pip_dec_t    the record (registered)
============== ===== ============ =================================================

Timing
------

An instruction on ``i_*`` in cycle t is on ``o_*`` in cycle t+2, in order, one per cycle.
Stage 1 (cycle t) decodes the encoding: the five unit decoders run in parallel on the
instruction bits and exactly one of them, or none, recognizes it; the result is registered.
Stage 2 (cycle t+1) computes the operand shapes, the legality checks and evl from the
registered result and the snapshot, and registers the record.

Kill: in a cycle with ``i_kill_valid``, every stage register holding a tag x with
``(x - i_kill_tag) mod 2^IB_TAG_W < IB_DEPTH`` (the killed tag or a younger one) is cleared at
the end of the cycle, and so is an instruction entering in that cycle with such a tag. The
output shown in the kill cycle is not suppressed (the IB drops it). Reset clears both stages.

Record fields
-------------

Fields apply to every instruction the decoder recognizes. When ``legal`` = 0 because of a
legality rule other than the built-class set, the fields other than ``legal`` are unspecified;
when the instruction is RVV-legal but its class is not built (see "Built classes"), every field
is as it would be if it were legal, only ``legal`` = 0. A test therefore compares the whole
record when the model calls the instruction RVV-legal, and ``legal`` always.

================ ============================================================================
field            encoding
================ ============================================================================
legal            1: RVV-legal with this snapshot and its class is built
unit             ``pip_unit_e``, by channel class (tables below)
op               unit operation code: ``pip_valu_op_e`` for ARITH0; the codes of the tables
                 below for ARITH1, ARITH2, PERM and LSU
vm               instruction bit 25 (1: unmasked)
vd, vs1, vs2     instruction bits [11:7], [19:15], [24:20], always as encoded (for memory
                 instructions vd is vd or vs3, vs1 is rs1, vs2 is rs2 / vs2 / lumop)
src1             what the vs1 field supplies: SRC1_VREG a vector register read (.vv, .wv,
                 .vvm, .mm, .vs, vcompress); SRC1_XREG scalar operand A (.vx, .vf, .wx, .wf,
                 .vxm, .vfm, vmv.s.x, vfmv.s.f, vfmv.v.f, every memory instruction: the base
                 address); SRC1_IMM the 5-bit immediate (.vi, .wi, .vim); SRC1_NONE otherwise
                 (sub-code or count in the field: unary groups, vmv<nr>r.v)
vs2_rd           vs2 is read as a vector register (the index of indexed accesses included)
vd_rd            vd is read as a true source: accumulator of multiply-add forms, store data
vd_wr            vd is written (0 for stores and for instructions with a scalar result)
vd_mask          vd has mask layout: compares, vmadc/vmsbc, mask logicals, vmsbf/vmsif/vmsof
vs1_mask         vs1 has mask layout: mask logicals, vcompress
vs2_mask         vs2 has mask layout: mask logicals, vcpop, vfirst, vmsbf/vmsif/vmsof, viota
v0_rd            ``!vm``: v0 is read as mask, carry-in or merge select
eew_vd/vs1/vs2   log2 of the operand's element width in bytes (0 e8 .. 3 e64)
emul_vd/vs1/vs2  log2 of the operand's EMUL, -3 .. 3 (4-bit two's complement)
nonseq_vs1/vs2   the operand is read out of element order (see below)
evl              effective vl: vl; for whole-register accesses and vmv<nr>r.v
                 NREG * VLEN / EEW; for vlm.v/vsm.v ceil(vl / 8)
vxsat_wr         may set vxsat: vsaddu, vsadd, vssubu, vssub, vsmul, vnclipu, vnclip
fp               uses frm or may set fflags (see the ARITH2 and PERM tables)
xres             returns a scalar result: vmv.x.s, vfmv.f.s, vcpop.m, vfirst.m
mem_store        1: STORE-FP (memory instructions; 0 otherwise)
mem_mop          instruction bits [27:26] (memory; 0 otherwise)
mem_umop         bits [24:20] for unit-stride accesses (lumop / sumop), 0 otherwise
mem_nf           bits [31:29] (memory; 0 otherwise)
================ ============================================================================

Operand shape rules (they fix ``eew_*`` and ``emul_*``):

- An operand that is not accessed (vd with ``vd_rd = vd_wr = 0``, vs1 with ``src1 !=
  SRC1_VREG``, vs2 with ``vs2_rd = 0``) has eew = 0 and emul = 0.
- A mask-layout operand has eew = 0 and emul = 0 (one register, one bit per element).
- A *single* operand (element 0 only: scalar operand and result of reductions, vmv.s.x,
  vfmv.s.f, vmv.x.s, vfmv.f.s) has its element width and emul = 0.
- Whole-register operands (vl<n>re<eew>.v, vs<n>r.v, vmv<nr>r.v) have emul = log2(NREG).
- vlm.v/vsm.v: eew = 0, emul = 0.
- Every other operand has EEW = SEW x 2^w for its width factor w (notation ``S`` w=0, ``2S``
  w=1, ``S/2`` w=-1, ``S/4``, ``S/8``), or a fixed EEW (memory data and index width, 16 for
  vrgatherei16's vs1), and EMUL = LMUL x EEW / SEW.

In the tables: ``S``, ``2S``, ``S/2`` .. as above; ``m`` mask layout; ``1S``/``12S`` single
operand at SEW / 2*SEW; ``-`` not accessed; ``aS``/``a2S``
vd at S / 2S, also read (``vd_rd = 1``). Forms: ``vv``
src1 = VREG, ``vx``/``vf`` XREG, ``vi`` IMM; ``wv``/``wx``/``wi`` the same with vs2 at ``2S``.

ARITH0 (VALU)
-------------

``op`` = ``pip_valu_op_e``. All: ``fp`` = 0, ``xres`` = 0, ``nonseq`` = 0.

=================================== ============= =========== ===== ===== ===== ==============
instruction                         forms         op          vd    vs2   vs1   notes
=================================== ============= =========== ===== ===== ===== ==============
vadd                                vv vx vi      ADD         S     S     S
vsub                                vv vx         SUB         S     S     S
vrsub                               vx vi         RSUB        S     S     -
vminu vmin vmaxu vmax               vv vx         MINU..MAX   S     S     S
vand vor vxor                       vv vx vi      AND OR XOR  S     S     S
vsll vsrl vsra                      vv vx vi      SLL..SRA    S     S     S
vadc                                vvm vxm vim   ADC         S     S     S     vm = 0 only
vsbc                                vvm vxm       SBC         S     S     S     vm = 0 only
vmadc                               vv vx vi      MADC        m     S     S     vm 0: carry-in
vmsbc                               vv vx         MSBC        m     S     S     vm 0: borrow
vmerge (vm = 0)                     vv vx vi      MERGE       S     S     S
vmv.v.v/.v.x/.v.i (vm = 1)          vv vx vi      MERGE       S     -     S     vs2 field = 0
vmseq vmsne                         vv vx vi      MSEQ MSNE   m     S     S
vmsltu vmslt                        vv vx         MSLTU MSLT  m     S     S
vmsleu vmsle                        vv vx vi      MSLEU MSLE  m     S     S
vmsgtu vmsgt                        vx vi         MSGTU MSGT  m     S     -
vsaddu vsadd                        vv vx vi      SADDU SADD  S     S     S     vxsat_wr
vssubu vssub                        vv vx         SSUBU SSUB  S     S     S     vxsat_wr
vssrl vssra                         vv vx vi      SSRL SSRA   S     S     S
vnsrl vnsra                         wv wx wi      NSRL NSRA   S     2S    S
vnclipu vnclip                      wv wx wi      NCLIPU ..   S     2S    S     vxsat_wr
vaaddu vaadd vasubu vasub           vv vx         AADDU..     S     S     S
vwaddu vwadd vwsubu vwsub           vv vx         WADDU..     2S    S     S
vwaddu.w vwadd.w vwsubu.w vwsub.w   wv wx         WADDU..     2S    2S    S
vzext.vf2/vf4/vf8                   (OPMVV)       ZEXT        S     S/2.. -     NONE
vsext.vf2/vf4/vf8                   (OPMVV)       SEXT        S     S/2.. -     NONE
vmand vmnand vmandn vmxor           mm            MAND..      m     m     m     vm = 1 only
vmor vmnor vmorn vmxnor             mm            MOR..       m     m     m     vm = 1 only
vid.v                               (OPMVV)       ID          S     -     -     vs2 field = 0
vmv.s.x                             (OPMVX)       MV_SX       1S    -     -     XREG; vm = 1,
                                                                                vs2 field = 0
vmv<nr>r.v, nr = 1 2 4 8            (OPIVI)       MV_NR       nr    nr    -     NONE; vm = 1;
                                                                                EEW = SEW
=================================== ============= =========== ===== ===== ===== ==============

``vs1 = -`` with a vx/vi form: the scalar or immediate operand is used, no vector is read.

ARITH1 (integer multiply, iterative operations)
-----------------------------------------------

=================================== ============= ============ ===== ===== ===== =============
instruction                         forms         op           vd    vs2   vs1   notes
=================================== ============= ============ ===== ===== ===== =============
vmul vmulh vmulhu vmulhsu           vv vx         0 1 2 3      S     S     S
vwmul vwmulu vwmulsu                vv vx         4 5 6        2S    S     S
vmacc vnmsac vmadd vnmsub           vv vx         7 8 9 10     aS    S     S
vwmacc vwmaccu vwmaccsu             vv vx         11 12 13     a2S   S     S
vwmaccus                            vx            14           a2S   S     -
vsmul                               vv vx         15           S     S     S     vxsat_wr
vdiv vdivu vrem vremu               vv vx         16 17 18 19  S     S     S
vfdiv                               vv vf         20           S     S     S     fp; FP SEW
vfrdiv                              vf            21           S     S     -     fp; FP SEW
vfsqrt.v                            (VFUNARY1)    22           S     S     -     fp; FP SEW
=================================== ============= ============ ===== ===== ===== =============

ARITH2 (floating point)
-----------------------

Every instruction here requires an FP element width (see Legality). ``fp`` = 1 except where the
notes say ``nofp``.

=================================== ============= ============ ===== ===== ===== =============
instruction                         forms         op           vd    vs2   vs1   notes
=================================== ============= ============ ===== ===== ===== =============
vfadd vfsub                         vv vf         0 1          S     S     S
vfrsub                              vf            2            S     S     -
vfmul                               vv vf         3            S     S     S
vfmadd vfnmadd vfmsub vfnmsub       vv vf         4 5 6 7      aS    S     S
vfmacc vfnmacc vfmsac vfnmsac       vv vf         8 9 10 11    aS    S     S
vfwadd vfwsub                       vv vf         12 13        2S    S     S
vfwadd.w vfwsub.w                   wv wf         12 13        2S    2S    S
vfwmul                              vv vf         14           2S    S     S
vfwmacc vfwnmacc vfwmsac vfwnmsac   vv vf         15 16 17 18  a2S   S     S
vfmin vfmax                         vv vf         19 20        S     S     S
vfsgnj vfsgnjn vfsgnjx              vv vf         21 22 23     S     S     S     nofp
vmfeq vmfne vmflt vmfle             vv vf         24 25 26 27  m     S     S
vmfgt vmfge                         vf            28 29        m     S     -
vfclass.v                           (VFUNARY1)    30           S     S     -     nofp
vfmerge.vfm (vm = 0)                vf            31           S     S     -     nofp
vfmv.v.f (vm = 1)                   vf            31           S     -     -     nofp; vs2 = 0
vfmv.s.f                            (VWFUNARY0)   32           1S    -     -     nofp; XREG;
                                                                                 vm = 1, vs2 = 0
vfcvt/vfwcvt/vfncvt (VFUNARY0)      (OPFVV)       33           conv  conv  -     sub-code in
                                                                                 vs1 field
vfrsqrt7.v vfrec7.v (VFUNARY1)      (OPFVV)       34 35        S     S     -
=================================== ============= ============ ===== ===== ===== =============

Conversions (op 33, the kind in the vs1 field): single-width (vs1 = 00000, 00001, 00010, 00011,
00110, 00111): vd S, vs2 S, FP width SEW in {32, 64}. Widening (01000, 01001, 01110, 01111: FP to
integer; 01010, 01011: integer to FP; 01100: FP to FP): vd 2S, vs2 S; allowed SEW {32, 64}, {16,
32}, {32} respectively (then limited by EEW <= 64). Narrowing (10000, 10001, 10110, 10111: FP to
integer; 10010, 10011: integer to FP; 10100, 10101: FP to FP): vd S, vs2 2S; allowed SEW {16,
32}, {32, 64}, {32} respectively (then limited by EEW <= 64). Other vs1 values are reserved.

PERM (permutes, reductions, mask and scalar reads)
--------------------------------------------------

=================================== ============= ============ ===== ===== ===== =============
instruction                         forms         op           vd    vs2   vs1   notes
=================================== ============= ============ ===== ===== ===== =============
vslideup                            vx vi         0            S     S     -     no vd/vs2 ovl
vslidedown                          vx vi         1            S     S*    -
vslide1up                           vx (OPMVX)    2            S     S     -     no vd/vs2 ovl
vslide1down                         vx (OPMVX)    3            S     S     -
vfslide1up                          vf            4            S     S     -     no ovl; FP SEW
vfslide1down                        vf            5            S     S     -     FP SEW
vrgather                            vv vx vi      6            S     S*    S     no ovl
vrgatherei16                        vv            7            S     S*    e16   no ovl
vcompress                           vm (vm = 1)   8            S     S     m     no ovl; vst0
vredsum vredand vredor vredxor      vs (OPMVV)    9 10 11 12   1S    S*    1S    vst0
vredminu vredmin vredmaxu vredmax   vs (OPMVV)    13 14 15 16  1S    S*    1S    vst0
vwredsumu vwredsum                  vs (OPIVV)    17 18        12S   S*    12S   vst0
vfredusum vfredosum                 vs (OPFVV)    19 20        1S    S*    1S    vst0; fp
vfredmin vfredmax                   vs (OPFVV)    21 22        1S    S*    1S    vst0; fp
vfwredusum vfwredosum               vs (OPFVV)    23 24        12S   S*    12S   vst0; fp
vcpop.m                             (OPMVV)       25           -     m     -     vst0; xres
vfirst.m                            (OPMVV)       26           -     m     -     vst0; xres
vmsbf.m vmsif.m vmsof.m             (OPMVV)       27 28 29     m     m     -     no ovl; vst0
viota.m                             (OPMVV)       30           S     m     -     no ovl; vst0
vmv.x.s                             (OPMVV)       31           -     1S*   -     xres; vm = 1
vfmv.f.s                            (OPFVV)       32           -     1S*   -     xres; vm = 1;
                                                                                 FP SEW
=================================== ============= ============ ===== ===== ===== =============

``S*``: ``nonseq_vs2`` = 1 (read out of element order: gathers, slide-down, reductions; and
the scalar moves, which read element 0 also when vl = 0 or vstart >= vl, so their read must be
tracked whatever the body is). The
one-element slides read source EG j and j+1 for destination EG j, in increasing order, so they
are sequential. ``vst0``: vstart must be 0. ``no ovl``: vd may not overlap vs2 (and vs1 where it is
a vector). The PERM FP instructions need an FP element width; only the reductions have
``fp`` = 1. The reductions' vd and vs1 and the scalar moves are single operands.

LSU (memory)
------------

``op`` = 0 load, 1 store. ``mem_*`` as encoded; ``src1`` = XREG (base address). Data EEW ``de``
= the width field (000 8, 101 16, 110 32, 111 64); ``D`` = data operand at EEW de (EMUL = LMUL x
de / SEW); ``I`` = index operand at EEW de with ``nonseq_vs2`` = 1 while the data is at SEW. The
index operand is described in the vs2 fields (``vs2``, ``eew_vs2`` = de, ``emul_vs2`` = log2(LMUL
x de / SEW), ``vs2_rd`` = 1, ``nonseq_vs2`` = 1), which the scheduler keeps as its read range of
role ``ROLE_VS2`` (scheduler specification, "Scoreboard entry"); the vs1 field holds rs1 and
``src1`` = XREG.

=================================== ============ ===== ===== ===== ==============================
instruction                         mop / umop   vd    vs2   evl   notes
=================================== ============ ===== ===== ===== ==============================
vle<de>.v / vse<de>.v               00 / 00000   D     -     vl
vle<de>ff.v                         00 / 10000   D     -     vl    loads only
vlm.v / vsm.v                       00 / 01011   e8    -     mask  de = 8, nf = 0, vm = 1
vl<n>re<de>.v, n = 1 2 4 8          00 / 01000   n     -     whole vm = 1; works with vill
vs<n>r.v, n = 1 2 4 8               00 / 01000   n     -     whole de = 8 only; vm = 1; vill ok
vlse<de>.v / vsse<de>.v             10           D     -     vl    stride in operand B
vluxei / vloxei / vsuxei / vsoxei   01 / 11      S     I     vl    index EEW = de
=================================== ============ ===== ===== ===== ==============================

Loads: ``vd_wr`` = 1. Stores: ``vd_rd`` = 1 (vs3), ``vd_wr`` = 0. For nf != 0 (segments, not
whole-register) the record describes the first field group; fields occupy ``nf + 1``
consecutive groups. Encodings with mew = 1, another width, a reserved lumop/sumop, or a
whole-register count other than 1, 2, 4, 8 are not recognized (illegal).

Legality
--------

An instruction is legal when one unit decoder recognizes it and every rule below holds. Each
rule follows the RISC-V "V" Vector Extension 1.0 (sections 3.4, 5.2, 5.3, 7, 11 to 16):

1. **vtype**: for every instruction except whole-register loads, stores and vmv<nr>r.v:
   ``vill = 0``, vsew <= 3, vlmul != 4, and SEW <= LMUL x ELEN (the rule vsetvl applies for
   fractional LMUL); and vl <= VLMAX = LMUL x VLEN / SEW.
2. **vstart**: vstart < VLMAX of the instruction (LMUL x VLEN / SEW; evl for whole-register
   accesses and vmv<nr>r.v; VLEN / 8 for vlm/vsm). vstart = 0 for reductions, vcpop, vfirst,
   vmsbf, vmsif, vmsof, viota and vcompress.
3. **Widths**: every accessed operand's EEW is 8 .. 64 and EMUL 1/8 .. 8 (widening at SEW = 64,
   vzext.vf8 below SEW = 64, narrowing beyond, memory EEW/SEW ratios); FP instructions (ARITH2,
   vfdiv, vfrdiv, vfsqrt, FP slides, FP reductions, vfmv.f.s) need SEW in their allowed set:
   {32, 64} unless the conversion table above says otherwise (no Zvfh in this release).
4. **Alignment**: an operand with EMUL > 1 has a register number that is a multiple of EMUL
   (mask and single operands are not checked); a group must end at or below v31 (segments: all
   nf + 1 field groups).
5. **Overlap** of vd (when written) with vs2 and vs1 (when read as vectors), with register
   groups of max(1, EMUL) registers and mask layout counting as EEW 1:

   - no overlap, or equal EEW: legal;
   - destination EEW smaller: legal only if vd = the source's register number;
   - destination EEW larger: legal only if the source EMUL >= 1 and the source group is the
     highest-numbered part of the destination group;
   - instructions marked "no ovl" (vrgather*, vcompress, vslideup, vslide1up, vfslide1up,
     viota, vmsbf/vmsif/vmsof, indexed segment loads): any overlap is illegal;
   - reductions: no overlap rule.
6. **v0**: a masked instruction (vm = 0) whose vd is written with non-mask layout and is not a
   single operand may not have vd = v0 (vadc, vsbc, vmerge, vfmerge included); vmsbf, vmsif,
   vmsof also not when masked.
7. **Encoding**: the vm, vs1 and vs2 values that a table fixes (vm = 0 only, vm = 1 only, field
   = 0); reserved funct6/funct3 combinations and sub-codes are not recognized.
8. **Segments** (section 7.8): recognized and checked: the nf + 1 field groups fit in 8
   registers ((nf + 1) x max(1, EMUL) <= 8) and end at or below v31; an indexed segment load's
   field groups do not overlap its index group at all; mask loads and stores have no segment
   form. Unit-stride segments (and their fault-only-first form) are class SEGMENT, strided
   segments class SEG_STRIDED and indexed segments class SEG_INDEXED; all three are built.
9. **Built classes**: the class of the instruction is in the built set.
10. **Rounding mode**: an FP instruction that rounds with the dynamic rounding mode (FMA-class
    operations, vfdiv, vfrdiv, vfsqrt, vfrec7, the rounding conversions, the FP sum
    reductions) is illegal while the snapshot's frm is reserved (5 .. 7). Sign injection,
    min/max, compares, classify, merges and moves, vfrsqrt7, the exact widening conversions
    and the RTZ and round-to-odd conversions are legal with any frm, as in the reference
    model.

vset* (OPCFG), other major opcodes and scalar LOAD-FP/STORE-FP widths are not recognized.

Built classes
-------------

The set of built classes is one localparam of the shared package, ``pip_pkg::CLS_BUILT``, with
the class codes ``pip_pkg::CLS_*``; ``pip_dec_chk`` applies it, and the test benches give the same
set to the reference model. The class of an instruction is its unit for ARITH0, ARITH1, ARITH2
and PERM, and for the LSU one of:

================ =================================================== =======================
class            instructions                                        built in this release
================ =================================================== =======================
ARITH0           every ARITH0 instruction                            yes
ARITH1           every ARITH1 instruction                            yes
ARITH2           every ARITH2 instruction                            yes
PERM             every PERM instruction                              yes
LD_UNIT          vle<de>.v                                           yes
LD_FOF           vle<de>ff.v                                         yes
LD_MASK          vlm.v                                               yes
LD_WHOLE         vl<n>re<de>.v                                       yes
LD_STRIDED       vlse<de>.v                                          yes
LD_INDEXED       vluxei, vloxei                                      yes
ST_UNIT          vse<de>.v                                           yes
ST_MASK          vsm.v                                               yes
ST_WHOLE         vs<n>r.v                                            yes
ST_STRIDED       vsse<de>.v                                          yes
ST_INDEXED       vsuxei, vsoxei                                      yes
SEGMENT          vlseg<nf>e<de>.v, vlseg<nf>e<de>ff.v, vsseg<nf>e<de>.v yes
SEG_STRIDED      vlsseg<nf>e<de>.v, vssseg<nf>e<de>.v                yes
SEG_INDEXED      vluxseg, vloxseg, vsuxseg, vsoxseg (nf != 0)        yes
================ =================================================== =======================

Classes SEGMENT, SEG_STRIDED and SEG_INDEXED are the memory instructions with nf != 0 that are
not whole-register accesses, by mop (unit-stride, strided, indexed); the class codes are 15, 16
and 17 (``CLS_W`` = 5), in the reference model as in ``pip_pkg``.

Enabling a unit is one change to ``CLS_BUILT``.

Corner cases
------------

- vl = 0 and vstart >= vl are legal (only vstart >= VLMAX is illegal); the record is the same.
- Fractional LMUL: EMUL below 1 occupies one register; no alignment check.
- With vill set, whole-register loads/stores and vmv<nr>r.v stay legal; vmv<nr>r.v uses the
  snapshot's vsew as EEW (0 when the host passes the vtype CSR of a vill state), and EEW = 8
  when vsew is a reserved value (4 .. 7).
- The record of an instruction that is not recognized has ``legal`` = 0, the raw fields
  (``vm``, ``vd``, ``vs1``, ``vs2``) as encoded, ``v0_rd`` = ``!vm``, and every other field 0
  (``unit`` = UNIT_ARITH0, ``op`` = 0, ``src1`` = SRC1_NONE, ``evl`` = 0).

Assertions
----------

At most one unit decoder recognizes an instruction (one-hot); control registers are never X
after reset.
