Permute and reduction unit (pip_perm)
=====================================

``pip_perm`` executes every instruction of the PERM class (decoder specification, "PERM"):
slides, vrgather and vrgatherei16, vcompress, integer and floating-point reductions, vcpop.m,
vfirst.m, vmsbf.m, vmsif.m, vmsof.m, viota.m, vmv.x.s and vfmv.f.s. It takes issued
instructions (``pip_iss_t``) in order, turns each into a sequence of *steps* (one VRF read or
none, and at most one result token each), checks every step with the scoreboard, reads its
operands through the one VRF read requester it owns (``RQ_PERM``, logical port 7, shared with
the LSU), runs them through a datapath per operation class and sends credit-reserved result
tokens (``pip_res_t``) to the writeback. Word addresses, the VRF layout, the scoreboard rules
and the merge rule are those of :doc:`../architecture`; the results equal those of the
reference model (:doc:`model`), which writes agnostic elements as ones.

Files (``rtl/perm/perm.f``, in compile order):

====================== ==============================================================
file                   content
====================== ==============================================================
pip_perm_pkg.sv        descriptor, step and pre-token types, element helpers
pip_perm_desc.sv       instruction descriptor at acceptance (combinational)
pip_perm_step.sv       instruction queue, step generator, hazard stage
pip_perm_rdq.sv        launched-step queue, VRF request, read delay line, ordering gate
pip_perm_slide.sv      slides and vcompress (byte rotator with the previous EG held)
pip_perm_rot.sv        DLEN-wide byte rotator into a 2 x DLEN window
pip_perm_gather.sv     vrgather, vrgatherei16 (index decode, byte crossbar)
pip_perm_red.sv        integer reductions (per-lane accumulation, lane and word tree)
pip_perm_fred.sv       FP reductions (element order on private pip_fma / pip_fpmisc)
pip_perm_mask.sv       vcpop, vfirst, vmsbf/vmsif/vmsof, viota, scalar moves, completions
pip_perm_res.sv        result stage: byte enables, mask merge, old-destination queue
pip_perm.sv            top: the above, credits, idle
====================== ==============================================================

Common cells used: ``pip_fifo``, ``pip_credit_cnt``. Cluster units used as private instances:
``pip_fma``, ``pip_fpmisc`` (file lists ``rtl/cluster/fma.f``, ``rtl/cluster/fpmisc.f``, compiled
before ``rtl/perm/perm.f``).

Notation: ``DB`` = DLEN/8 bytes per EG (32 Edge-DSP, 16 Sensor-Hub); ``EGS`` = EGS_PER_REG;
``u`` = log2 bytes of an element width; ``EPE(u) = DB >> u`` elements per EG; ``vlmax`` =
LMUL x VLEN / SEW; ``NSRC`` = number of EGs of a source group holding elements below vlmax =
``EGS << lmul`` for LMUL >= 1, else 1. "EG j of an operand" is word ``reg*EGS + j``. A *mask
word* k is word ``reg*EGS + k`` of a mask-layout operand (bits ``[k*DLEN, (k+1)*DLEN)``).
``clamp(x, n)`` is x limited to ``[0, n]``.

Parameters
----------

=============== ========================= ==================================================
name            default                   meaning
=============== ========================= ==================================================
RES_CREDITS     ``resq_depth(UNIT_PERM)`` result-queue credits held at reset, >= 1
RDQ_DEPTH       4                         launched steps waiting for their VRF grant, >= 2
OLDQ_DEPTH      4                         old-destination words in flight, >= 1
FBUF_DEPTH      2                         source EGs buffered for an FP reduction, >= 1
=============== ========================= ==================================================

Elaboration stops (``$error``) if a parameter is below its bound, NLANES is not a power of two
of at least 2, EGS_PER_REG is not a power of two, or LANE_W is not 64.

Ports
-----

Clock ``i_clk`` and synchronous active-low reset ``i_rst_n``. Types from ``pip_pkg``.

================== ===== ======================== ==============================================
port               dir   type                     meaning
================== ===== ======================== ==============================================
*issue*
i_iss_valid        in    logic                    instruction offered (scheduler,
                                                  ``unit_valid[UNIT_PERM]``)
o_iss_ready        out   logic                    accepts (registered)
i_iss              in    pip_iss_t                the instruction
*scoreboard*
o_hz_req           out   pip_hz_req_t             hazard check of the step in the hazard stage
                                                  (registered), port ``HZ_PERM``
i_hz_ok            in    logic                    the check passes (same cycle)
*VRF read*
o_rreq             out   pip_vrf_rreq_t           read request of requester ``RQ_PERM``, held
                                                  until granted; ``role`` = the operand role
i_rgnt             in    logic                    granted this cycle
i_rrsp             in    pip_vrf_rrsp_t           data, VRF_RD_LAT cycles after the grant
i_v0               in    logic [VLEN-1:0]         flop copy of v0
*writeback*
o_res              out   pip_res_t                result token (registered), source
                                                  ``UNIT_PERM``
i_res_credit       in    logic                    one result-queue entry freed
*status*
o_idle             out   logic                    nothing held in the unit (registered state
                                                  only)
================== ===== ======================== ==============================================

Handshakes: an instruction is taken when ``i_iss_valid && o_iss_ready``. ``o_hz_req`` is held
unchanged until the step launches. ``o_rreq`` is held unchanged until ``i_rgnt``; once valid
it stays valid. ``o_res`` is sent only with a credit in hand and has no ready.

Instruction acceptance and descriptor
-------------------------------------

An accepted instruction's descriptor (``pip_perm_ins_t``, computed from ``i_iss`` in the
acceptance cycle by ``pip_perm_desc``) enters a 2-entry instruction queue at the end of that
cycle. ``o_iss_ready`` is high while the queue is not full (a register; a full queue takes no
instruction in the cycle it pops one). The descriptor holds: sb_id, op, SEW ``sew``,
destination width ``eew_vd`` (``sew + 1`` for the widening reductions), vl, vstart, vta, vma,
frm, ``mask_en = !vm`` (vcompress and the scalar moves have vm = 1), the register bases,
``empty`` (vl = 0, or vstart >= vl for slides and gathers), vlmax, NSRC, the EG ranges below,
and per class:

* slides: ``offc = min(OFFSET, VLEN)`` (OFFSET = ``opa`` for .vx, the zero-extended 5-bit
  immediate for .vi, 1 for the one-element slides), the byte rotation ``s``, the source EG
  offset ``delta`` (below), the highest needed source EG ``src_hi`` with its valid flag, the
  zero limit ``zl`` of vslidedown, the scalar ``xs`` of vslide1up/down (``opa`` truncated to
  SEW) and vfslide1up/down (``opa`` at SEW 64; at SEW 32 ``opa[31:0]`` if ``opa[63:32]`` is all
  ones, else the canonical NaN 0x7fc00000: RISC-V "V" Vector Extension 1.0, section 5.3 and the
  F extension's NaN boxing);
* gathers: the index width ``iew`` (SEW, or 1 = 16 bits for vrgatherei16), ``rho = iew - sew``,
  the highest index EG ``idx_hi = ((vl-1) << iew) >> log2(DB)``, and for .vx/.vi the scalar
  index (``opa`` or the zero-extended immediate) decoded as ``s_valid = index < vlmax``,
  ``s_seg = index >> log2(EPE)``, ``s_sel = index mod EPE``;
* the first and last destination EG ``j_lo = (vstart << sew) >> log2(DB)``,
  ``j_hi = ((vl-1) << sew) >> log2(DB)`` and the last mask word ``k_hi = (vl-1) >> log2(DLEN)``.

Steps
-----

A step is one entry of ``pip_perm_step_t``: a *kind*, the datapath *path* that executes it, at
most one VRF read (``rd_en``, role, word), the destination word it may write (checked, see
"Hazards"), flags ``first`` (first step of its kind in the instruction: resets running state),
``last`` (carries the instruction's final token), ``emit`` (produces a token), ``maybe``
(produces a token or returns its credit, vcompress only), ``use_old`` (its token merges an old
destination word read by an earlier OLD step), ``wait`` (the FIN of a reduction) and the
per-EG element bounds relative to the EG ``vj`` of the step at width ``eew``:

* ``lo_c = clamp(vstart - vj*EPE, EPE)``: elements below are prestart;
* ``hi_c = clamp(vl - vj*EPE, EPE)``: elements at or above are tail;
* ``ob_c = clamp(offc - vj*EPE, EPE)`` for vslideup, else 0: body elements below are old;
* ``zl_c = clamp(zl - vj*EPE, EPE)`` for vslidedown, else EPE: elements at or above read zero.

For mask-word steps the same bounds are taken in bits with ``DLEN`` in place of EPE.

Kinds: ``OLD`` (read the old destination word, role ``ROLE_VS3``, into the old-destination
queue), ``PRIME`` (first source EG of a slide, no token), ``SRC`` (a source EG, role
``ROLE_VS2``), ``IDX`` (an index EG, role ``ROLE_VS1``, or the scalar index), ``MASKW`` (a mask
word), ``VS1`` (the scalar element 0 of vs1), ``IOTA`` (one viota destination EG, no read),
``TAIL`` (one vcompress destination EG after the source pass, no read), ``FIN`` (the result of a
reduction, with the old destination word read when ``vta = 0``), ``MV`` (vmv.x.s/vfmv.f.s) and
``CMPL`` (a completion token, no read).

The step generator forms one step per cycle into the hazard stage; an instruction's first step
follows the previous instruction's last one in the next cycle (no bubble between
instructions). Per instruction (``need_old(j)`` is defined under "Merge and tail"):

================== ==========================================================================
instruction        steps, in order
================== ==========================================================================
any, ``empty``     one CMPL (emit, last). vmv.x.s/vfmv.f.s are never empty.
vslideup, vslide-  PRIME: source EG ``c = j_lo + delta - 1``; then for j = j_lo .. j_hi:
down, v(f)slide1up OLD j if ``need_old(j)``; SRC: source EG ``c = j + delta`` (emit; last at
/down              j_hi). A PRIME or SRC reads vs2 EG c only if ``src_ok`` and
                   ``0 <= c <= src_hi``; otherwise its data is zero.
vrgather.vv,       for j = j_lo .. j_hi: OLD j if needed; IDX (below); SRC c = 0 .. NSRC-1 (the
vrgatherei16       last one emits; last at j_hi).
vrgather.vx/.vi    for j: OLD j if needed; IDX (no read); if ``s_valid`` one SRC c = ``s_seg``
                   (emit), else the IDX emits (all elements zero).
vcompress          for k = 0 .. j_hi: MASKW (vs1 mask word ``k >> (3 + sew)``, role
                   ``ROLE_VS1``) if k = 0 or it starts a new mask word; SRC k (maybe). Then for
                   w = 0 .. j_hi: OLD w if ``vta = 0``; TAIL w (maybe; last at j_hi).
reductions         VS1 (vs1 EG 0); SRC c = 0 .. ``((vl-1) << sew) >> log2(DB)``; FIN (wait,
(integer and FP)   emit, last; reads the old vd EG 0 when ``vta = 0``).
vcpop.m, vfirst.m  MASKW k = 0 .. k_hi (vs2 mask word k); the one at k_hi emits (last).
vmsbf/vmsif/vmsof  for k = 0 .. k_hi: OLD k if ``mask_en && !vma``; MASKW k (emit; last at k_hi).
viota.m            for j = 0 .. j_hi: OLD j if needed; MASKW (vs2 mask word ``j >> (3 +
                   sew)``) if j = 0 or new word; IOTA j (emit; last at j_hi).
vmv.x.s, vfmv.f.s  MV: vs2 EG 0 (emit, last), whatever vl and vstart are.
================== ==========================================================================

IDX of vrgather.vv / vrgatherei16 for destination EG j: with ``rho >= 0`` (index EGs per
destination EG ``2^rho``: vrgatherei16 at SEW 8 has two IDX steps, halves h = 0 and 1),
index EG ``g = (j << rho) + h``; with ``rho < 0`` (one index EG serves ``2^-rho`` destination
EGs), ``g = j >> -rho``, read only for j = j_lo and for ``j mod 2^-rho = 0`` (otherwise the
index EG held from the last read is used). An index EG above ``idx_hi`` is not read (its
elements only feed tail elements).

Source EG offset of the slides, with ``O = offc << sew`` bytes and ``q = O >> log2(DB)``:

============== =============================== =====================================
op             s (byte rotation)               delta (source EG of destination EG j)
============== =============================== =====================================
vslideup       ``O mod DB``                    ``-q``
vslidedown     ``(DB - O mod DB) mod DB``      ``q + (O mod DB != 0)``
v(f)slide1up   ``2^sew``                       0
v(f)slide1down ``DB - 2^sew``                  1
============== =============================== =====================================

``src_hi`` (highest source EG any body element reads, ``src_ok`` = 0 when there is none):
vslideup ``(vl-1-offc)`` if offc < vl; vslidedown ``min(vl-1+offc, vlmax-1)`` if offc < vlmax;
vslide1up ``vl-2`` if vl >= 2; vslide1down ``vl-1`` if vl >= 2; each element index ``x`` gives EG
``(x << sew) >> log2(DB)``. ``zl = vlmax - offc`` for vslidedown (0 if offc >= vlmax).

Hazards
-------

``o_hz_req`` (from the hazard-stage register): ``valid`` for every step that reads or checks a
write (every step except CMPL); ``sb_id``; ``rd_valid[role]``, ``rd_word[role]`` for the step's
read; ``wr_valid`` and ``wr_word`` = ``vd*EGS + j`` with j the destination EG (or mask word) of
the step's iteration, for every step of an instruction that writes vd (all but vcpop, vfirst
and the scalar moves); reductions check ``vd*EGS`` on every step. A step launches in the cycle
its check passes (or without a check) when the launched-step queue has room, a result credit is
held if it emits (``emit`` or ``maybe``), an old-destination credit if it is an OLD step or a
FIN that reads, and an FP-buffer credit if it is an SRC of an FP reduction; otherwise it is held
and checked again (the conditions are monotonic).

This matches the scheduler's view (decoder specification, "PERM"; scheduler specification,
"Scoreboard entry"):

* every read is checked word by word against older writers (RAW), so a read out of element
  order (gather sources, slide-down, reduction sources) never uses a word an older instruction
  has not written; the scheduler keeps the read pointer of a ``nonseq`` role at its first word,
  so younger writers of those groups wait until this instruction is done;
* sequential roles are read in increasing word order, each word once: vslideup, vslide1up,
  vslide1down (vs2, with the previous EG held), vcompress (vs2 and the vs1 mask), the gather
  index (vs1), the mask sources of vcpop/vfirst/vmsbf/vmsif/vmsof/viota and the scalar vs1 of
  reductions, so read progress is monotonic;
* the destination is written in increasing word order, one token per word; a word w written by
  vcompress at a step of source EG k >= w was checked at the step of EG w, and the checks are
  monotonic (older pointers never move back), so the check of the step's own word suffices;
* the old destination (``ROLE_VS3``) is checked for RAW like any read; vd is not a true source,
  so that role has no scoreboard range;
* within an instruction, every read of a word precedes the token that writes it (slides read
  source EG ``c >= j`` before writing EG j when vd = vs2 is legal; reductions write only after
  all reads);
* v0 is read from ``i_v0`` at the datapath, after the instruction's first check passed: the
  scoreboard's v0 rules keep it stable until the instruction is done.

Contract items on the decoder: every out-of-order source carries ``nonseq`` (gather sources,
vslidedown, reduction sources). vmv.x.s and vfmv.f.s read vs2 EG 0 whatever vl is; the
scheduler specification asks the decoder to mark that operand out of order, so that it has a
read range also when vl = 0 and a younger writer of vs2 waits for the read.

Launched steps, VRF reads and ordering
--------------------------------------

Launched steps enter a queue of ``RDQ_DEPTH`` entries (``pip_perm_rdq``). The head with a read
drives ``o_rreq`` (``sb_id``, role, word) until ``i_rgnt``; a head without a read passes in its
first cycle at the head (a *self-grant*). A granted step enters a delay line of VRF_RD_LAT
cycles and reaches the datapath (cycle ``D0``) together with its data ``i_rrsp`` (zero for a
step without a read); one step per cycle at most.

Every path produces its token a fixed number of cycles ``Lc`` after D0 (``o_res.valid`` in
cycle ``D0 + Lc``): slides and vcompress 5, gathers 2, vmsbf/vmsif/vmsof 2, vcpop/vfirst 3,
viota 4, FIN, MV and CMPL 2. An emitting step (``emit`` or ``maybe``) is granted only when its
token would leave after every token already scheduled: a counter ``rem`` holds the cycles left
until the last scheduled token, and the head may be granted when ``VRF_RD_LAT + Lc > rem``; at
the grant ``rem`` becomes ``VRF_RD_LAT + Lc - 1``, otherwise it counts down to 0. Tokens
therefore leave in step order and never collide; a bubble appears only where an instruction
of a shorter path follows one of a longer path. A FIN with ``wait`` is granted only when its
reduction result is ready (integer tree done or FP engine done); the readiness is cleared at
that grant. The request stays valid once shown (``rem`` only decreases; readiness stays set).

Datapaths
---------

Cycle D0 is the data cycle of a step. ``vj``-based v0 bits: ``v0[vj*EPE(eew) + e]`` for element
slot e (element layouts) or ``v0[vj*DLEN +: DLEN]`` (mask words), taken from ``i_v0`` at D0.
An element is *active* when ``mask_en = 0`` or its v0 bit is 1.

Old-destination queue (``pip_perm_res``): the data of every OLD step, and of a FIN that reads,
is pushed at D0 (``OLDQ_DEPTH`` entries, credits taken at launch). The token of a step with
``use_old`` pops it at the result stage; a vcompress TAIL that emits nothing pops and drops it.

**Slides** (``pip_perm_slide`` with ``pip_perm_rot``). D0 and D1 register the source EG; D2
rotates it by ``s`` bytes into a 2 x DLEN window ``rot = src << 8s``; D3 forms the destination
EG ``low(rot) | held`` and sets ``held = high(rot)`` (the previous EG's bytes that spill into
the next destination EG); PRIME only sets ``held``. Then vslidedown zeroes element slots at or
above ``zl_c``; vslide1up puts ``xs`` into element 0 of destination EG 0, vslide1down into
element ``hi_c - 1`` of EG j_hi (element vl-1). The token follows in D4 (result stage).
This implements vd[i] = vs2[i - OFFSET] (vslideup, i >= OFFSET), vs2[i + OFFSET] or 0 beyond
vlmax (vslidedown), vs2[i-1] / xs at 0 (vslide1up), vs2[i+1] / xs at vl-1 (vslide1down)
(RISC-V "V" Vector Extension 1.0, section 16.3).

**vcompress** (same module, same rotator). In the cycle before D0 (the step is in the last
delay register): the SRC's element bits of the vs1 mask word (held from its MASKW, or taken from
a MASKW in its D0 in the same cycle), restricted to ``e < hi_c``; D0: their exclusive prefix
counts (a log-depth prefix sum); D1: the
selected elements are packed to the low slots (slot t takes the element with prefix count t);
D2: the packed EG is rotated by ``(cnt mod EPE) << sew`` bytes, where ``cnt`` is the running
count of packed elements (reset by the first SRC), and ``cnt`` advances by the EG's count;
D3: ``comb = low(rot) | held``; if ``cnt mod EPE`` plus the EG's count reaches EPE, destination
EG ``cnt / EPE`` is complete: it is emitted with every element new and ``held = high(rot)``,
else ``held = comb`` and the credit is returned. TAIL w at D3, with ``D = cnt / EPE``: w < D
emits nothing (the EG was emitted; credit returned, old word dropped) unless w = j_hi, which
sends a completion token (``lane_we = 0``, last); w = D emits ``held`` with elements below
``cnt mod EPE`` new and the rest tail; w > D emits all tail. The elements of the destination
from the packed count on are tail (the model's choice, :doc:`model`).

**Gathers** (``pip_perm_gather``). IDX at D0: for every destination element slot e of EG j the
index (vs1 element e at SEW, or 16-bit element ``n`` of the index EG: ``n = e - h*DB/2`` for
SEW 8, ``n = e`` for SEW 16, ``n = (j mod 2^-rho)*EPE + e`` otherwise; the scalar for
.vx/.vi) is decoded into valid (``index < vlmax``), source EG ``index >> log2(EPE)`` and element
``index mod EPE``, expanded per destination byte into a source byte number and registered; the
accumulator is cleared (h = 0). SRC c at D0: every byte whose valid source EG equals c takes its
source byte through a DB:1 byte crossbar. Bytes with an invalid index stay zero. The last SRC
(or the IDX without SRC) emits; the token follows in D1.

**Integer reductions** (``pip_perm_red``). VS1 at D0 stores vs1's first lane word. SRC at D0:
inactive elements and elements at or above ``hi_c`` are replaced by the identity (0 for sum,
or, xor, maxu; all ones for and, minu; the largest signed value for min; the smallest for max);
for vwredsum(u) adjacent element pairs are sign- (zero-) extended to 2 x SEW and added. D1: per
lane ``acc = first ? x : acc op x`` at the destination width (partitioned 64-bit operation). After
the last SRC (``vj = j_hi``) the accumulator goes through log2(NLANES) cross-lane steps (lane i with
lane i + N/2^(l+1)), three in-word steps (upper with lower 32, 16 and 8 bits, each only while the
element width is at most that size) and a step combining vs1's element, one step per cycle on
NLANES/2 partitioned ALUs (one reduction at a time: the next one's steps follow its FIN). The result
is held with a ready flag, set 6 + log2(NLANES) cycles after the last SRC's D0, for the FIN.
All integer operations are associative and commutative modulo 2^width, so the result equals the
model's element-order result.

**FP reductions** (``pip_perm_fred``). VS1 at D0 loads the accumulator and clears the flags.
SRC at D0 writes the EG and its active-element bits (v0, ``e < hi_c``) into a buffer of
FBUF_DEPTH entries. The engine takes the lowest active element not yet done of the head entry,
issues ``acc op element`` to a private ``pip_fma`` (FP_ADD at ``sew``; FP_WADD at sew 3 with
``b_ext = 1`` for the widening sums) or ``pip_fpmisc`` (FP_MIN/FP_MAX), one element active
(``eact = 1``), ``frm`` of the instruction, from a request register; the response (5 or 3 cycles
later) becomes the accumulator and its fflags are ORed. The next element is issued in the
response cycle with the response as operand, so an active element costs 6 (sums) or 4 (min/max)
cycles; an EG without active elements left is popped in one cycle and its buffer credit
returned. After the last EG the result is ready for FIN. Elements are thus added in element
order, as the model does for the ordered and the unordered sums; an instruction without active
elements returns vs1's element unchanged, with no flag.

**Result merge of both reductions** (``f_fin_pre`` in ``pip_perm_pkg``). The FIN of an integer
or FP reduction builds its pre-token with one function: the 64-bit result in element 0 of vd
(``lo_c`` = 0, ``hi_c`` = 1, no mask, element width ``eew``), ``TK_ELEM``, the word ``vd *
EGS_PER_REG``, ``last``, the instruction's ``vta`` and ``vma``, ``pop_old`` = the step's
``use_old`` (the old destination word merged under the tail policy), and the flags (the FP
engine's accrued flags; none for integer reductions). Each datapath registers it at the end of
the FIN's D0: the data fields are loaded by the FIN and have no reset, ``valid`` and
``pop_old`` are reset and are cleared in every cycle without a FIN.

**Mask operations** (``pip_perm_mask``). vcpop/vfirst: D0: ``x = word & active & (bit <
hi_c)``, per-lane population count and lowest set bit; D1: the running count and the first set
index (``k*DLEN + lane*64 + bit`` of the first word with a bit) are updated; the last step's
token (D2) carries ``xres`` = the count, or the first index (all ones if none).
vmsbf/vmsif/vmsof: D0: with ``found`` (a set active bit in an earlier word, reset by the first
step) and the exclusive prefix OR ``p`` of x, result bit i is ``!found && !p[i] && !x[i]``
(sbf), ``!found && !p[i]`` (sif), ``!found && !p[i] && x[i]`` (sof) (RISC-V "V" Vector Extension
1.0, sections 15.4 to 15.6). viota: D0: the EG's EPE mask bits (from the held vs2 word),
restricted to active body elements, 8-bit chunk prefix counts and chunk totals; D1: chunk bases
from the running count (reset by the first IOTA) and the count update; D2: element values =
base + prefix, truncated to SEW (section 15.8). MV: D0: vmv.x.s gives vs2 element 0
sign-extended from SEW to 64 bits; vfmv.f.s gives element 0, NaN-boxed (upper 32 bits ones) at
SEW 32 (section 16.1). CMPL: a completion token with ``xres`` = 0 (vcpop), all ones (vfirst),
0 otherwise.

Merge and tail
--------------

Element status of a token at element width u (destination EG ``vj``), as in :doc:`seq`:

=============== ========================================= =======================
element e       status                                    byte enables
=============== ========================================= =======================
e < lo_c        prestart                                  old
e < ob_c        vslideup, body below OFFSET               old
e >= hi_c       tail                                      ones if vta, else old
body, active    result                                    new
body, inactive  masked off                                ones if vma, else old
=============== ========================================= =======================

Per class: slides, gathers and viota use the table with ``mask_en``; vcompress tokens have
``lo_c = 0``, ``mask_en = 0`` and ``hi_c`` = the number of packed elements in the EG; reductions
write destination EG 0 at ``eew_vd`` with ``lo_c = 0``, ``hi_c = 1`` (element 0 new, the rest
tail; RISC-V "V" Vector Extension 1.0, section 14: the result goes to element 0 of vd under the
tail policy); vmsbf/vmsif/vmsof merge bit by bit in the result stage (active body bits new,
inactive body bits one if vma else old, bits at or above vl one: mask destinations are
tail-agnostic) and send ``be_new`` all ones. vcpop, vfirst, vmv.x.s, vfmv.f.s and CMPL send
``lane_we = 0`` (no write). Every written token has ``lane_we`` all ones.

``need_old(j)`` (element layouts): ``mask_en && !vma``, or j = j_lo and ``vstart mod EPE !=
0``, or j = j_hi and ``vl mod EPE != 0`` and ``vta = 0``, or vslideup and ``j*EPE < offc``.
vcompress reads every destination word's old value when ``vta = 0``; a reduction reads vd EG 0
when ``vta = 0``; vmsbf/vmsif/vmsof read when ``mask_en && !vma``.

Written words, as the model writes them: slides and gathers EG j_lo .. j_hi (EGs wholly below
OFFSET of a vslideup included, with all bytes old); vcompress EG 0 .. j_hi; reductions EG 0 of vd
(not when vl = 0); viota and the mask-producing instructions every EG or mask word holding an
element below vl. A partial instruction never reaches PERM (every PERM instruction resolves as
cannot trap), and ``vta`` is the scheduler's.

Credits, throughput and latency
-------------------------------

A result credit (``RES_CREDITS``, refilled per ``i_res_credit`` and per returned vcompress
credit) is taken at launch by every step with ``emit`` or ``maybe``. A credit taken in cycle h
is available again in cycle ``h + 1 + VRF_RD_LAT + Lc + W + 1`` at the earliest (grant in h+1,
token in ``h + 1 + VRF_RD_LAT + Lc``, W = 2 cycles to ``i_res_credit``, one cycle in the
counter): with ``VRF_RD_LAT`` = 3, 12 cycles for slides and vcompress, 9 for gathers. With
``RESQ_DEPTH`` = 8 a slide without old-destination reads therefore sustains 8 tokens per 12
cycles; 12 credits would sustain one per cycle.

Read rate: one step per cycle. Cycles per instruction with no conflict (n = destination EGs,
m = source EGs read, o = OLD steps):

===================== ===================================================================
instruction           steps
===================== ===================================================================
slides                1 + n + o
vrgather.vv           n x (1 + NSRC) + o (+ n for vrgatherei16 at SEW 8): EG-squared
vrgather.vx/.vi       n x 2 + o
vcompress             m + (mask words) + n + (n if vta = 0)
integer reductions    1 + m + 1; the FIN passes 6 + log2(NLANES) cycles after the last SRC's D0
FP reductions         1 + m + 1 steps; 6 cycles per active element (sums), 4 (min/max)
vcpop, vfirst         mask words; vmsbf/vmsif/vmsof: words + o; viota: n + words + o
vmv.x.s, vfmv.f.s     1
===================== ===================================================================

Latency from acceptance (cycle 0): first hazard check in cycle 2; with the check passing and
the read granted at once, D0 of the first step in cycle 5 and its token on ``o_res`` at
``5 + Lc``.

Deviation from the architecture (FP reductions)
-----------------------------------------------

The architecture ("Permute and reduction unit") has unordered FP reductions accumulate per lane
on lane FMAs borrowed through the cluster arbiter and then combine across lanes in log2(lanes)
steps. This unit instead owns one ``pip_fma`` and one ``pip_fpmisc`` and computes every FP
reduction, ordered or unordered, in element order:

* Results: a tree rounds differently from element order; the reference model computes the
  unordered sums in element order, and the scoreboard compares bit by bit. Matching the model
  needs element order, a dependence chain through one adder, so a borrowed set of lane FMAs
  would give no speed-up for it.
* Arbiter and scalar bound: the cluster guarantees the host's scalar fmadd.d a lane-0 FMA slot
  with at most one wait while ARITH2 keeps every other slot (at most 9 cycles end to end). A
  third requester would either break that bound or have to take slots from ARITH2, whose
  pipeline never stalls by design (credits at issue), lowering the vfmacc rate below its target.
  The arbiter would also need a response route back to PERM in every lane.
* Area: one FMA and one FP misc unit (the size of one lane's pair) against input multiplexers
  and response routing on NLANES lane units; at Sensor-Hub (2 lanes) the private pair costs half
  the lanes' FMA area, at Edge-DSP a quarter.

Cost: an unordered FP sum takes about 6 cycles per active element instead of about
(source EGs + log2 lanes) steps. This deviation belongs in the known-issues list.

Reset, idle
-----------

Reset empties the instruction queue, the hazard stage, the launched-step queue, the delay line,
every path's pipeline and buffers and the old-destination queue, clears the running state and
``rem``, and restores the credits. Datapath registers have no reset. There is no kill input (only
committed instructions reach PERM). ``o_idle`` is high when all of these are empty, ``rem`` is
0, no reduction result is pending and ``o_res`` is not valid.

Assertions
----------

Issued instruction belongs to UNIT_PERM; ``o_hz_req`` stable until launch; ``o_rreq`` stable
and valid until granted; grant only with a request; read data exactly with the steps that read,
VRF_RD_LAT cycles after their grant; at most one pre-token per cycle; no push into a full queue
(instruction, launched-step, old-destination, FP buffer) and no pop of an empty one; result,
old-destination and FP-buffer credits never under- or overflow; a token with ``use_old`` finds
an old word; a FIN is granted only with its result ready; tokens of an instruction in increasing
word order; controls never unknown after reset.

Status
------

Run (designer's checks, both configurations): Verilator ``-Wall`` lint and slang lint of
``pip_perm`` with an explicit file list (packages, ``pip_fifo``, ``pip_credit_cnt``,
``pip_popcount``, ``pip_lzc``, the FMA and FP misc file lists, ``rtl/perm/perm.f``): clean;
Verible format: clean; Yosys ``read_slang`` elaboration of ``pip_perm`` (``proc``, no latch, no
asynchronous flop, ``flatten``, ``check -assert``): clean (about 23,400 cells at Edge-DSP and
16,700 at Sensor-Hub before mapping). A private smoke harness (not in the repository) drove
``pip_perm`` with random legal PERM instructions of every operation (random vtype, vl at the EG
boundaries, vstart, masks, policies, offsets, indices and scalars), a hazard responder with the
scoreboard's RAW/WAW/v0 rules and random stalls, random VRF grants and random credit delays,
with assertions on and random initial state, and compared every written word, completion,
fflags and scalar result with the reference model: 4 x 3,000 instructions at Edge-DSP and
3 x 3,000 at Sensor-Hub without a mismatch, and 200 instructions per operation at Edge-DSP.
Latency to the first token matched the figures above (for example vmv.x.s: token 7 cycles
after acceptance). A private copy of ``pip_top`` with the unit connected (requester
``RQ_PERM``, hazard port ``HZ_PERM``, result source ``UNIT_PERM``) and ``CLS_PERM`` in the
built set ran the top-level bench with a private directed-random program of 300 PERM
instructions mixed with dependent vadd.vi, loads and whole-register stores (5 seeds at
Edge-DSP, 4 at Sensor-Hub; every VRF write, completion and the memory image checked by the
scoreboard against the model), and the bench's directed and rand tests: all passed.

Not run: the unit tests written from this document (they do not exist yet), the integration
in the repository's ``pip_top``, synthesis and timing. Timing points to confirm in synthesis:
the hazard-stage launch enable (``i_hz_ok`` to the step register and the queue), the step
formation (bounds: a VL_W-bit subtract and clamp after a shift), the gather index decode
(a 16:1 index select, a VL_W-bit compare and the per-byte expansion in one cycle), the vcompress
packing crossbar and the viota chunk prefix counts.

Not built
---------

Everything specified above is built. Known limits: the FP reductions run in element order (see
"Deviation"); vcompress reads every destination word's old value when ``vta = 0``, also for
words its source pass already wrote; a slide is limited to 8 tokens per 12 cycles by the result
credits.
