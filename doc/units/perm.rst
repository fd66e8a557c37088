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
pip_perm_fred_units.sv FP reductions: execution stage (operand select, partials, units)
pip_perm_fred.sv       FP reductions: source buffer, tree and element-order engine
pip_perm_fcmp.sv       FP min/max of one lane word (one cycle), for the tree
pip_perm_fadd_core.sv  FP addition of one element (one format), 4 stages
pip_perm_fadd.sv       FP adder of one lane word: one binary64 or two binary32 additions
pip_perm_mask.sv       vcpop, vfirst, vmsbf/vmsif/vmsof, viota, scalar moves, completions
pip_perm_res.sv        result stage: byte enables, mask merge, old-destination queue
pip_perm.sv            top: the above, credits, idle
====================== ==============================================================

Common cells used: ``pip_fifo``, ``pip_credit_cnt``, ``pip_popcount``. The FP reductions run on
private adders of this unit (``pip_perm_fadd``), not on the cluster's FMA; see "FP reductions:
where the operations run".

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
RDQ_DEPTH       2                         launched steps waiting for their VRF grant, >= 2
OLDQ_DEPTH      4                         old-destination words in flight, >= 1
FBUF_DEPTH      6                         source EGs buffered for an FP reduction, >= 1
=============== ========================= ==================================================

Depths, each from the loop it covers (``VRF_RD_LAT`` = 3):

* RDQ_DEPTH: a step pushed in cycle t is at the head and can be granted in t+1, so one entry
  in flight and one arriving keep one step per cycle; a refused grant fills the second entry
  and the hazard stage then holds the next step itself. More entries add nothing to the rate.
* OLDQ_DEPTH (OLD steps and FINs that read; a vcompress TAIL carries its own old word): an OLD
  step's credit is taken at its launch h and given back when the token that
  merges the word leaves the result stage, at the earliest in ``h + 1 + 1 + VRF_RD_LAT + 5``
  (the next step's grant, its data cycle, the slide path), a loop of 10 cycles; instructions
  with an OLD step per token run at two steps per token, so full rate needs 5 words; 4 are
  kept (4 tokens per 10 cycles for masked-undisturbed slides instead of 5), because such
  slides are not among the rate targets and a word is DLEN bits.
* FBUF_DEPTH: a buffer credit returns 6 cycles after its launch (grant, VRF_RD_LAT read
  cycles, push, pop), so 6 entries keep FP reduction reads at one EG per cycle
  ("Datapaths", FP reductions).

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
o_hz_nxt           out   pip_hz_req_t             look-ahead request: the request ``o_hz_req``
                                                  shows in the next cycle
i_hz_ok            in    logic                    the check of ``o_hz_req`` passes (in the
                                                  cycle of the request; in pip_top a flop of
                                                  the scheduler's look-ahead port)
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
i_scan_en          in    logic                    scan shift: opens the register bank clock
                                                  gates (default 0)
================== ===== ======================== ==============================================

Handshakes: an instruction is taken when ``i_iss_valid && o_iss_ready``. ``o_hz_req`` is held
unchanged until the step launches; ``o_hz_nxt`` announces it one cycle ahead (see "Hazards"). ``o_rreq`` is held unchanged until ``i_rgnt``; once valid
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
``TAIL`` (one vcompress destination EG after the source pass; reads that old destination word,
role ``ROLE_VS3``, when ``vta = 0``, merged in the slide path), ``FIN`` (the result of a
reduction, with the old destination word read when ``vta = 0``), ``MV`` (vmv.x.s/vfmv.f.s) and
``CMPL`` (a completion token, no read).

The step generator forms one step per cycle into the hazard stage; an instruction's first step
follows the previous instruction's last one in the next cycle (no bubble between
instructions). Per instruction (``need_old(j)`` is defined under "Merge and tail"):

================== ==========================================================================
instruction        steps, in order
================== ==========================================================================
any, ``empty``     one CMPL (emit, last). vmv.x.s/vfmv.f.s are never empty.
vslideup, vslide-  PRIME: source EG ``c = j_lo + delta - 1``, only if it reads (``prime``);
down, v(f)slide1up then for j = j_lo .. j_hi: OLD j if ``need_old(j)``; SRC: source EG
/down              ``c = j + delta`` (emit; last at j_hi). A PRIME or SRC reads vs2 EG c only
                   if ``src_ok`` and ``0 <= c <= src_hi``; otherwise its data is zero.
                   ``prime`` = that condition for ``c = j_lo + delta - 1``; without a PRIME
                   the SRC of j_lo carries ``first`` and starts from a zero held EG (what
                   a PRIME without a read would leave).
vrgather.vv,       for j = j_lo .. j_hi: OLD j if needed; IDX (below); SRC c = 0 .. NSRC-1 (the
vrgatherei16       last one emits; last at j_hi).
vrgather.vx/.vi    for j: OLD j if needed; IDX (no read); if ``s_valid`` one SRC c = ``s_seg``
                   (emit), else the IDX emits (all elements zero).
vcompress          for k = 0 .. j_hi: MASKW (vs1 mask word ``k >> (3 + sew)``, role
                   ``ROLE_VS1``) if k = 0 or it starts a new mask word; SRC k (maybe). Then
                   the generator waits for the packed count P (below) and takes
                   ``D = P >> log2(EPE)``, the first destination EG the source pass does not
                   complete: if ``D <= j_hi``, for w = D .. j_hi: TAIL w (emit; last at j_hi;
                   reads vd word w when ``vta = 0``); else one CMPL (emit, last, no write).
                   Words below D are written by the source pass and are never read back.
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

``o_hz_nxt`` is the look-ahead request (scheduler specification, "Same-cycle and look-ahead
ports"): in cycle c, the request ``o_hz_req`` shows in c+1, formed from the input of the
hazard-stage register. When the stage loads in c (it is empty or its step launches, an
instruction is at the queue head and the generator is not waiting for vcompress's packed count)
it is the request of the step formed now (``valid`` low for a CMPL or a PH_SINGLE step without a
read); when the stage's step launches in c and nothing is loaded, ``valid`` is low; otherwise it
is the current request. The scheduler checks it one cycle ahead against the state its
registers take at the end of c and answers ``i_hz_ok`` in c+1 from a register, with the value
of a same-cycle answer to ``o_hz_req`` in c+1, so the unit's timing and step rate do not
change (a step still launches in the cycle its check passes). The step fields come from
registers (queue head, phase, iteration and gather counters) through the step formation (the
slide's source EG ``j + delta``, the word adds of the register bases); only the select depends on
``i_hz_ok`` through the launch, so the path from ``i_hz_ok`` to ``o_hz_nxt`` is the launch AND
and a two-input multiplexer per request bit. The first look-ahead request of an instruction
accepted in cycle t is in t+1; its scoreboard entry is loaded at the end of t at the latest
(the scheduler issues an instruction at the earliest in the cycle after its allocation, the
cycle in which it loads the entry). An assertion
checks ``o_hz_req`` against the previous cycle's ``o_hz_nxt``. The unit bench
(``dv/tests/perm``) answers ``o_hz_req`` in the same cycle and leaves ``o_hz_nxt`` unused;
pip_top connects it to the scheduler's ``i_hz_nxt[HZ_PERM]`` (``HZ_PERM`` in ``HZ_AHEAD``).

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
* v0 is read from ``i_v0`` one cycle before the datapath's D0, after the instruction's first
  check passed: the scoreboard's v0 rules keep it stable until the instruction is done.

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
reduction datapath reports the result *ready*: the result is final, or it will be final by the
FIN's data cycle VRF_RD_LAT cycles later (integer tree: at most VRF_RD_LAT steps left; FP
tree: the root row returns within VRF_RD_LAT - 1 cycles); the readiness is cleared at that
grant (a grant before the result is final leaves no ready flag behind). The request stays
valid once shown (``rem`` only decreases; readiness stays set).

Datapaths
---------

Cycle D0 is the data cycle of a step. ``vj``-based v0 bits: ``v0[vj*EPE(eew) + e]`` for element
slot e (element layouts) or ``v0[vj*DLEN +: DLEN]`` (mask words). They are selected from
``i_v0`` one cycle before D0, with the step in the last delay register, registered and carried
to D0 with the step, so that no path runs from ``i_v0`` through the bit select into a datapath's
first operation in one cycle. An element is *active* when ``mask_en = 0`` or its v0 bit is 1.

Old-destination queue (``pip_perm_res``): the data of every OLD step, and of a FIN that reads,
is pushed at D0 (``OLDQ_DEPTH`` entries, credits taken at launch). The token of a step with
``use_old`` pops it at the result stage. A TAIL's old word takes no entry and no credit: it is
the TAIL's own read and travels in the slide path's source registers.

**Slides** (``pip_perm_slide`` with ``pip_perm_rot``). D0 and D1 register the source EG; D2
rotates it by ``s`` bytes into a 2 x DLEN window ``rot = src << 8s``; D3 forms the destination
EG ``low(rot) | held`` and sets ``held = high(rot)`` (the previous EG's bytes that spill into
the next destination EG); PRIME only sets ``held``, and an SRC with ``first`` (no PRIME) takes a
zero ``held``. Then vslidedown zeroes element slots at or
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
else ``held = comb`` and the credit is returned. TAIL w at D3 (w >= D, with ``D = cnt / EPE``
at the end of the pass): w = D emits ``held`` with elements below ``cnt mod EPE`` new and the
rest tail; w > D emits all tail. With ``vta = 0`` the TAIL's read data (the old word w, rotated
by 0 into the low half of the window) replaces the tail elements at D3 and the token has every
element new (``hi_c = EPE``, no old-destination pop), which writes the same bytes as the
tail-undisturbed merge. The elements of the destination from the packed count on are tail (the
model's choice, :doc:`model`).

Packed count P of vcompress: every vcompress MASKW carries as ``hi_c`` the bits of its mask
word below vl, ``clamp(vl - k*DLEN, DLEN)``, and ``first`` on the first one. At its D0 the
selected bits below vl are counted per lane (``pip_popcount``); in D1 the lane counts are added
to the running total (reset by ``first``); at the D1 of the last MASKW (mask word
``j_hi >> (3 + sew)``) ``D = P >> log2(EPE)`` is registered and reported to the step generator
(one pulse), which holds it until the instruction's tail phase (phase TWAIT, no step) takes it
and continues at EG D in the next cycle. When the source group has several EGs per mask word
the count is known long before the source pass ends, so the wait costs one cycle; with one
source EG it costs up to VRF_RD_LAT + 4 cycles.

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
lane i + N/2^(l+1)), the in-word steps the destination width w (log2 bytes) needs (upper with
lower 32, 16 and 8 bits: ``3 - w`` steps, the wider ones are skipped) and a step combining vs1's
element, one step per cycle on NLANES/2 partitioned ALUs (one reduction at a time: the next
one's steps follow its FIN). The tree starts in the D1 of the last SRC and has
``log2(NLANES) + 3 - w + 1`` steps; the FIN is ready (may be granted) once at most VRF_RD_LAT
steps are left, so its data cycle follows the last step at once.
All integer operations are associative and commutative modulo 2^width, so the result equals the
model's element-order result.

**FP reductions** (``pip_perm_fred``, ``pip_perm_fcmp``). Two orders, both fixed by the
instruction alone (never by timing), and the reference model computes exactly the same
operations (:doc:`model`, "Reductions").

*Ordered sums* (vfredosum, vfwredosum) add one active element at a time in element order:
``acc = vs1[0]``, then for every active body element i in increasing order ``acc = acc + vs2[i]``
(an addition at SEW; at 64 bits with the element widened exactly to binary64 for vfwredosum),
each with one rounding in ``frm``. Inactive elements and elements at or above vl take no part;
without an active element the result is vs1[0] unchanged with no flag.

*Unordered reductions* (vfredusum, vfwredusum, vfredmin, vfredmax) use the *tree order*. With
``n = j_hi + 1`` source EGs (EG c holds elements ``c*EPE .. c*EPE + EPE - 1``), ``w`` = SEW (64
for vfwredusum), ``op`` = addition in ``frm`` (sums) or the RISC-V minimum/maximum (min/max),
and every operation on an EG vector applied to each of its w-bit slots of each lane word
independently:

1. Leaves. Every element slot of EG c that is inactive or at or above vl is replaced by the
   identity: -0.0 for the sums (+0.0 when ``frm`` = RDN), the canonical NaN for min/max; this
   is the additive identity of RISC-V "V" Vector Extension 1.0, section 14.3, and exact. For
   vfwredusum, leaf word l of EG c is the binary64 sum of its two binary32 elements (both
   widened exactly, one rounding); otherwise leaf c is EG c itself.
2. Pairing, in source order, as a binary counter: partials carry a level; for c = 0 .. n-1,
   ``v = leaf c`` at level 0; while a partial of v's level exists, ``v = op(partial, v)`` one
   level higher and the partial is removed; then v is kept as the partial of its level. After
   the last leaf the partials are folded from the lowest level up: ``v`` = the lowest,
   then ``v = op(p, v)`` for each remaining partial p in increasing level. (For n a power of
   two this is the balanced tree over the EGs.)
3. Lane pairs: for s = 1 .. log2(NLANES), lane words ``l < NLANES >> s``:
   ``v[l] = op(v[l], v[l + (NLANES >> s)])``.
4. Within the word (w = 32 only): ``v = op(slot 0, slot 1)`` of lane word 0.
5. Root: ``result = op(vs1[0], v)`` in slot 0 of lane word 0.

fflags are the OR of the flags of every operation of the order (both slots of an FP32 word in
steps 1 to 3, slot 0 in steps 4 and 5); identities raise none. Min and max are exact,
commutative and associative on the RISC-V total order (-0 below +0, NaN inputs ignored unless
all are NaN), so the tree gives the element-order result for every non-NaN vs1[0].

*No active element.* vl = 0 is ``empty`` (one CMPL, vd is not written), and vstart is 0 for
every reduction (decoder specification, "Legality"), so an FP reduction has no active element
when every body element [0, vl) is masked off. It still runs its steps and its order, whose
operations then see identities only and raise no flag; the result (RISC-V "V" Vector Extension
1.0, section 14.3) is:

* vfredmin, vfredmax, vfredosum, vfwredosum: vs1[0] unchanged, without canonicalizing a NaN and
  without a flag (the section requires this of min and max; an ordered sum without an active
  element makes no addition). For min and max the root row operates on no lane word, and the
  accumulator keeps the vs1[0] that VS1 loaded (see "Engine").
* vfredusum, vfwredusum: the root ``op(vs1[0], identity)`` like any other instruction: vs1[0]
  for every value but a NaN, which becomes the canonical NaN, with NV for a signalling NaN, as
  the section allows for these two (Spike gives the same result and flags).

Engine. SRC at D0 pushes the EG, its active-element bits (v0 bits selected a cycle earlier,
``e < hi_c``) and a last flag into a FIFO of FBUF_DEPTH entries (credit taken at launch). The
operations run on NLANES private adders (``pip_perm_fadd``, 4 cycles, see "FP reductions:
where the operations run") and NLANES comparators (``pip_perm_fcmp``: RISC-V fmin/fmax of one
lane word, one binary64 or two binary32 slots, NV for a signalling NaN input, registered, one
cycle). A *row* is one operation on NLANES lane words at once (lane word l on unit l). A tag
pipeline of R stages (R = 4 for sums, the adders' latency; 1 for min/max) carries each row's kind
and level;
``hold[k]`` (k = 0 .. J_W - 1) keeps one partial per level (a value of level J_W sums all
``2^J_W`` source EGs of a group of 8 registers and goes on to the lane steps at once).

Rows are *decided* one cycle before they *execute*. The decision (``pip_perm_fred``) uses
control state only: the tags, the level flags of ``hold``, the buffer head's flags and the
ordered-sum state; a row's tag in the last stage means that its result returns from the units
in the next cycle. The decision is registered as a row of select codes (``pip_fred_row_t``:
valid, lane words, slots, width, the operand sources of a and c, the levels read, the levels
the returning result or the head's leaf is written to, the accumulator load), and the head's
operands (leaf, widening halves, ordered element) are registered beside it. In the execution
cycle (``pip_perm_fred_units``) the operands are selected by those registered codes from the
partials, the returning result, the registered head operands, vs1[0] and the accumulator, and
drive the units; the partials and the accumulator are written in that cycle too. So the only
logic between a register and a unit's first stage is that multiplexer, and a row that uses a
result still executes in the cycle the result returns: a level costs R = 4 cycles (sums) or 1
(min/max), as an ordered element does. Every decision below is taken one cycle before its
execution; "returning" means returning in the execution cycle. Every cycle, in this
priority:

* a returning pairing result of level k: if ``hold[k]`` is full, the row ``op(hold[k],
  result)`` issues at level k+1 and ``hold[k]`` empties; else the result fills ``hold[k]``;
  a returning fold, lane, word or root result issues the next step of the order with it
  (the root's result is the reduction result: ready for the FIN);
* else the buffer head (leaves with identities applied) is taken: into ``hold[0]`` if empty,
  else the row ``op(hold[0], head)`` issues at level 1; for vfwredusum the head issues its
  widening row, whose result returns as a level-0 pairing result;
* when the last leaf is taken and no row is in flight, the fold starts: the two lowest full
  levels issue a fold row (or, with one full level, the lane steps start from it).

A flag records whether any leaf taken from the buffer had an active element (cleared by VS1).
A min/max root row decided without it has no lane word active (the comparators do not run and
raise nothing) and does not load the accumulator, which still holds vs1[0]; its tag runs as
usual, so the FIN's timing does not change.

A result and a head can both arrive in a cycle; a head that needs the units waits (it is
stored), a result never waits. Source EGs are therefore taken at one per cycle except in
cycles where a pairing result takes the units. With VRF_RD_LAT = 3 a buffer credit returns 6
cycles after it was taken (launch, grant, three read cycles, push, pop), so FBUF_DEPTH = 6
keeps the reads at one EG per cycle.

Ordered sums use unit 0 alone: the head's lowest active element not yet sent is issued with
``a = acc`` in the cycle the previous result returns (or with vs1[0] first), so an active element
costs 4 cycles; an EG without active elements left is popped in one cycle. After the last EG
the accumulator is ready for the FIN.

FIN readiness: the FIN's D0 comes VRF_RD_LAT cycles after its grant and takes the accumulator,
which the root's result (or the last ordered element's) loads in its execution cycle, one
cycle after its tag leaves the last stage. The engine reports *ready* once that tag is in stage
``R - VRF_RD_LAT + 1`` or later (min/max: stage 0), or after the result has been loaded.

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
credit) is taken at launch by every step with ``emit`` or ``maybe``. The unit's part of the
credit loop: a credit taken at launch in cycle h leaves as a token on ``o_res`` in cycle
``h + 1 + VRF_RD_LAT + Lc`` at the earliest (grant in h+1; Lc = 5 for slides and vcompress, the
longest path), and a credit given back in cycle x can be taken in cycle x+1 (the counter). With
W = the writeback's cycles from a token on ``o_res`` to its ``i_res_credit`` (its
specification; 2 today), the loop is ``L = 1 + VRF_RD_LAT + 5 + W + 1`` cycles, 12 with
VRF_RD_LAT = 3 and W = 2, and one token per cycle needs ``RES_CREDITS >= L``:

* **The unit needs 12 PERM result credits** (``resq_depth(UNIT_PERM)`` = 12 with W = 2; one more
  per extra cycle of W). With fewer credits C a slide sustains C tokens per L cycles.

Read rate: one step per cycle. Cycles per instruction with no conflict (n = destination EGs,
m = source EGs read, o = OLD steps, D = destination EGs completed by the vcompress source
pass):

===================== ===================================================================
instruction           steps
===================== ===================================================================
slides                p + n + o (p = 1 with a PRIME step, else 0)
vrgather.vv           n x (1 + NSRC) + o (+ n for vrgatherei16 at SEW 8): EG-squared
vrgather.vx/.vi       n x 2 + o
vcompress             (mask words) + m + 1 (wait) + max(n - D, 1), both tail policies
integer reductions    1 + m + 1; the FIN's token leaves about ``log2(NLANES) + 3 - w + 5`` cycles
                      after the last SRC's D0
FP reductions         1 + m + 1 steps; see below for the result
vcpop, vfirst         mask words; vmsbf/vmsif/vmsof: words + o; viota: n + words + o
vmv.x.s, vfmv.f.s     1
===================== ===================================================================

Rates these give at LMUL 8 with full credits and no read or hazard conflict (Edge-DSP, n = 16
destination EGs; Sensor-Hub n = 8):

* slides (.vx, .vi), vslide1up/vslide1down, unmasked or vma = 1, vl = vlmax: n tokens in
  ``p + n + o`` steps. vslidedown and vslide1down read their PRIME (p = 1, o = 0): 16/17 = 0.94
  EG per cycle at Edge-DSP (8/9 = 0.89 at Sensor-Hub). vslideup with 0 < OFFSET < EPE has no
  PRIME (its source EG would be -1) and one OLD step (EG 0 holds elements below OFFSET):
  16/17 = 0.94 (8/9); vslide1up has neither: 16/16 = 1.0;
* vcompress.vm, either tail policy: m = 16 source EGs in ``1 + 16 + 1 + max(16 - D, 1)``
  cycles: 0.84 EG per cycle with every element selected (D = 16), 0.62 with half of them
  (D = 8), 0.47 with none (D = 0);
* vrgather.vv LMUL 1 (n = NSRC = 2 at Edge-DSP, 1 at Sensor-Hub): ``n x (1 + NSRC)`` steps, 2 EGs
  per 6 cycles = 0.33 EG per cycle at Edge-DSP (0.5 at Sensor-Hub); at LMUL 8, 16 EGs in
  ``16 x 17`` steps, 0.059 EG per cycle.

FP reductions. Ordered sums: 4 cycles per active element (R), also across EG boundaries (an EG
leaves the buffer with its last element), plus a fixed start and end (first read, the decision
cycle of the first element, the FIN and the result stage): 128 elements take about 4 x 128 + 14
cycles from acceptance to the token, 4.1 cycles per element. Unordered:
source EGs are read at one per cycle (FBUF_DEPTH = 6), and the result is ready about
``4 x (log2(n) + log2(NLANES) + 2) + 1`` cycles after the last source EG is taken (min/max: 1
instead of 4). vfredusum.vs FP32 at LMUL 8 and vl 128 at Edge-DSP (n = 16): reads end near
cycle 22 after acceptance, the tree (4 pairing levels, 2 lane steps, the word step, the root:
8 rows of 4 cycles) follows, and the FIN, granted while the root row is in flight, puts the
token on ``o_res`` about 8 cycles earlier than with 5-cycle rows; the VRF write follows 2
cycles later (``bench_red`` measures issue to VRF write, "Status"); the target is at most 80
cycles from issue to the result's VRF write.

Latency from acceptance (cycle 0): first hazard check in cycle 2; with the check passing and
the read granted at once, D0 of the first step in cycle 5 and its token on ``o_res`` at
``5 + Lc``.

FP reductions: where the operations run
---------------------------------------

The architecture ("Permute and reduction unit") leaves the choice between the lanes' FMAs
borrowed through the cluster and a private adder tree to this specification. The unit uses
private adders:

* Scalar bound and vfmacc rate: the cluster gives the host's scalar fmadd.d a lane-0 FMA slot
  with at most one wait while ARITH2 keeps every other slot (at most 9 cycles end to end), and
  ARITH2's pipeline never stalls (credits at issue). A borrowing reduction could only use the
  slots ARITH2 and the scalar port leave free: it would starve under the very vfmacc load
  these targets are measured at, and every lane would need a request input, a response route
  back to PERM and a slot tag. Private units leave both figures untouched by construction.
* Ordered sums need the adder's result back at its input in the cycle it appears; that loop
  stays inside this unit, not across the lanes and ``pip_top``. At most 5 cycles per element
  including the fixed start and end of the instruction (128 elements in at most 640 cycles)
  needs a loop of 4 cycles, one less than the FMA's 5.
* Area: the reductions need additions only. A ``pip_fma`` driven as ``1.0 * a + c`` keeps its
  multiplier array, alignment window and adder of the fused width (about 2 x 53 + 53 bits);
  ``pip_perm_fadd`` is a plain adder of 53 + 3 bits for binary64 and two of 24 + 3 bits for
  binary32. Min/max use ``pip_perm_fcmp`` instead of ``pip_fpmisc``.
* Tests: the unit's bench needs no cluster model.

**The adder** (``pip_perm_fadd``, ``pip_perm_fadd_core``). Per lane word, a binary64 core and two
binary32 cores (element e of a binary32 pair on core e); each core takes ``a + c`` in one format
with one rounding in ``frm`` (all five RISC-V modes), subnormal inputs and outputs, the canonical
NaN for every NaN result, NV for a signalling NaN operand or inf - inf, OF with NX on overflow
(infinity or the largest finite number by rounding mode) and NX for an inexact sum; a sum never
underflows (a result below the normal range is exact), so UF and DZ stay 0, the flags the
FMA's addition gives. An exact zero sum is +0 (-0 under RDN) for operands of opposite signs and
the operands' sign otherwise (IEEE 754-2008, section 6.3). Only the cores of the active elements
(``eact``) run; the result of an inactive element is don't-care and raises nothing. Widening
operands (vfwredusum leaves, vfwredosum elements) are converted exactly to binary64 before the
adder (the conversion's NV for a signalling NaN goes to the flags). Latency 4, one operation
per cycle per lane word, never stalls:

1. unpack, special cases, the exponent compare and swap (the operand with the larger
   exponent is ``b``), the alignment of the other one by the exponent difference into
   ``P + 3`` bits (guard, round and a sticky bit of everything shifted out);
2. the sum, or both differences ``b - s`` and ``s - b`` (equal exponents can leave ``s`` the
   larger), the non-negative one selected with its sign;
3. the leading-zero count, the normalization shift (left, at most down to the minimum
   exponent, where the result is subnormal; or right by one after a carry), the exponent;
4. the rounding increment, the carry into the exponent, overflow, packing, the special results
   and flags.

Stage 1 is the stage the engine's forwarded operands enter (see "Engine"); it holds an 11-bit
exponent compare and a 6-level shifter, less than a 64-bit add.

Register bank clock gates
-------------------------

The rule of the cluster specification, "Register bank clock gates", applied to the permute
unit: each datapath register bank that shares one load condition loads on its own gated copy of
``i_clk`` (``pip_icg``) whose enable is that condition, instead of an enable multiplexer per bit
(the kit has no enable flop). The banks: the v0 words loaded before D0 (``pip_perm``); the
hazard stage's step (``pip_perm_step``); the D1, D2 and D3 stage registers, the vcompress mask
word and bits and the held EG of the slide path; the index word, the accumulator and the
pre-token of the gather path; the source stage, accumulators, tree, result and vs1 element of
the integer reductions; vs1[0], the head operands, the accumulator, the FIN pre-token and the
partial of each level (one gate per level) of the FP reductions, each stage of
``pip_perm_fadd_core`` (enable: the valid flag before it) and the result of ``pip_perm_fcmp``;
the vcpop/vfirst, viota stages, viota mask word and pre-token of the mask path; the result
register's fields (``pip_perm_res``). Valid flags, counters, the engine's state, the per-byte
gather selects (one small bank per byte, kept with their enables) and the instruction's
controls stay on ``i_clk``; the queues are the common cells' and unchanged. Where a pre-token or
token register was one struct, its valid (and ``pop_old``) bits are now registers of their
own on ``i_clk`` beside the gated data fields. The gate's latch samples the enable while the
clock is low, so an enable valid before the rising edge loads the bank on that edge, as the
enable did: behaviour and latency are unchanged. ``i_scan_en`` (in, ``logic``, 0 when not
connected) opens every gate; pip_top connects it to the scan enable. While it is high the banks
load outside their enables, so the unit's assertions are disabled by it as by reset
(integration guide, "DFT").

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
old-destination and FP-buffer credits never under- or overflow; FP engine: a pairing result
finds its level free or pairs, no row issues while one is already issued in that cycle, the
fold starts with nothing in flight; a token with ``use_old`` finds
an old word; a FIN is granted only with its result ready; tokens of an instruction in increasing
word order; controls never unknown after reset.

Status
------

Register bank clock gates (see that section), run at both configurations on this RTL: Verilator
``-Wall`` lint of ``pip_top`` and of ``pip_perm`` alone, slang lint of ``pip_top`` and the
Verible format check of ``rtl/perm``: clean; ``dv/tests/perm`` (8 tests) passes; the top-level
bench at Sensor-Hub ``--test '*/top_vpu/rand*'`` (25 tests) passes, and at Edge-DSP
``bench_perm`` and ``bench_red`` pass, every figure within its target (slides
0.941 to 1.000 EG per cycle, vcompress 0.593, vrgather.vv 0.333; vfredusum 64 cycles,
vfredosum 4.109 cycles per element, vredsum 32 cycles). A planted fault in a copy of the tree
(the gate of the slide path's second stage registers, ``b_r`` with enable ``a_valid_r``,
enabled by the first stage's condition ``d0_go``, one stage early)
failed all 8 tests of ``dv/tests/perm`` at Sensor-Hub. ``make elab`` at both configurations: no latch
but the clock gates', no loop, undriven or multiply driven net.
``make synth CONFIG=sensor_hub SYN_TOP=pip_perm`` on this RTL: 84,827 cells, 9,575 flops
(``u_fred`` 29,144, ``u_red`` 18,161, ``u_slide`` 10,063, ``u_gather`` 7,366, ``u_res`` 6,843,
``u_mask`` 6,023, ``u_step`` 4,111 cells); before, ``u_perm`` inside the whole-chip Sensor-Hub
``make synth CONFIG=sensor_hub`` had 94,714 cells and the same 9,575 flops (``u_fred`` 33,266,
``u_red`` 19,136, ``u_slide`` 12,213, ``u_gather`` 7,932, ``u_res`` 7,281, ``u_mask`` 7,191,
``u_step`` 4,548), so the gates save about 9,900 cells (the two runs differ also in the unit's
boundary: alone against inside pip_top). Slow corner: register to register +372 ps; the worst
path, -48 ps (TNS -930 ps), is the combinational input-to-output path ``i_hz_ok`` to
``o_hz_nxt`` under the flow's default port budget of a unit run alone; fast corner +163 ps
setup, worst hold -12 ps before placement (as in the whole-chip run before the change).

Run on the RTL of this revision (the rows decided a cycle ahead, ``pip_perm_fadd``, slides
without an empty PRIME, vcompress TAIL reads), designer's checks:

* Verilator ``-Wall`` lint and slang lint of ``pip_top`` at both configurations, Verible format
  check of ``rtl/perm``: clean. ``make elab`` at both configurations: no latch, loop, undriven or
  multiply driven net.
* ``make -C dv/model`` was not needed: the tree order, the element order and every result are
  unchanged (only the cycles at which rows execute move).
* ``pip_perm_fadd`` against the cluster's ``pip_fma`` driven as ``1.0 * a + c`` (an independent
  implementation of the same additions) in a private Verilator bench (not in the repository):
  349,890 random operations at Edge-DSP settings (binary64 and binary32 pairs, every rounding
  mode, operands biased to infinities, NaNs, zeros, subnormals, the largest exponents, equal
  and near-cancelling magnitudes and exponent differences around the alignment width): every
  active result and every flag equal. The same bench with a planted fault (round to nearest
  even without the ties-to-even term) reported mismatches.
* The unit bench ``dv/tests/perm`` as it stands (written against an earlier revision of this
  document), ``random_s1`` .. ``random_s4`` at Sensor-Hub: every token's data, written word,
  scalar result and flag equal to the model's (6,949 tokens, 5,104 words, 746 scalar results of
  seed 4); the errors it reports are all of its step-plan kinds ("hazard check of", "of hazard
  checks", "VRF read of"), the plans of vcompress, the PRIME-less slides and the TAIL reads
  having changed.
* Synthesis of the previous RTL (``make synth CONFIG=sensor_hub SYN_TOP=pip_perm``, the RTL
  before this revision): 158,158 cells, 11,962 flops; ``u_fred`` 97,080 cells, of them its four
  adder-only ``pip_fma`` cores 84,371 (``u_core64`` 32,207 and 32,227, ``u_core32`` 9,913 and
  10,024); worst setup slack -240 ps at the slow corner (TNS -24,828 ps), register to register
  from the engine's row selection into the first stage of ``pip_fma`` (``e_top1_r``,
  ``sh1_r``), +628 ps at the fast corner; ``u_red`` 19,051, ``u_slide`` 12,163, ``u_gather`` 7,936,
  ``u_mask`` 7,465, ``u_res`` 7,102, ``u_step`` 4,201 cells.

Not run on this revision: synthesis (the machine's one synthesis slot was taken by other runs, so
the cells and slack of ``pip_perm_fadd`` and of the registered rows are not measured); the Edge-DSP
synthesis; formal checks of the FP engine's control; the unit bench's other tests.

Not built
---------

Everything specified above is built. Known limits: vcompress with few selected elements stays
below 0.5 EG per cycle (``n - D`` tail steps after the pass); vrgather.vv is EG-squared;
masked-undisturbed slides are limited to 4 tokens per 10 cycles by OLDQ_DEPTH.
