Arithmetic sequencer (pip_seq)
==============================

``pip_seq #(CH)`` is the control of one arithmetic channel. It takes issued instructions
(``pip_iss_t``) in order, steps one element-group (EG) micro-op per cycle over the body
``[vstart, vl)``, checks every micro-op with the scoreboard, runs three operand streams ahead
into their own queues, aligns operands across lanes (widening, narrowing, extension, scalar
and immediate operands, v0 bits), drives the lane functional units, packs and merges their
results and pushes credit-reserved result tokens (``pip_res_t``) to the writeback. The same
module serves ARITH0 (VALU lanes, :doc:`valu`), ARITH1 and ARITH2; only the functional unit
behind it differs. Word addresses, the VRF layout, the scoreboard rules and the merge rule are
those of :doc:`../architecture` (sections "Pipelines", "Scoreboard and chaining", "Vector
register file", "Writeback").

Files: ``rtl/pkg/pip_valu_pkg.sv`` (functional-unit bus types, sequencer-internal types),
``rtl/seq/pip_seq.sv`` (top), ``pip_seq_ctrl.sv`` (instruction queue, stepping, hazard stage,
launch), ``pip_seq_desc.sv`` (instruction descriptor at acceptance), ``pip_seq_elem.sv``
(element status of a micro-op), ``pip_seq_opq.sv`` (one operand stream), ``pip_seq_align.sv``
(alignment stage), ``pip_seq_res.sv`` (result stage), ``pip_seq_mdq.sv`` (metadata queue).
File list ``rtl/seq/seq.f``.

Parameters
----------

=============== ============================ =================================================
name            default                      meaning
=============== ============================ =================================================
CH              0                            channel: 0 ARITH0, 1 ARITH1, 2 ARITH2 (< 3)
OPQ_DEPTH       ``VRF_RD_LAT + 4``           launch credits and request-queue entries per
                                             operand stream, >= 3 (7 with ``VRF_RD_LAT`` =
                                             3); also the micro-op queue's depth. The data
                                             queues hold ``VRF_RD_LAT + 3`` (vs2) and
                                             ``VRF_RD_LAT + 2`` (vs1, vd), see "Operand
                                             streams"
FU_LAT          2 / 3 / 5 for CH 0 / 1 / 2   largest fixed functional-unit latency; sizes
                                             the metadata queue to ``FU_LAT + 1`` entries
RES_CREDITS     ``pip_pkg::resq_depth(CH)``  result-queue credits held at reset, >= 1: 7 for
                                             ARITH0, 8 for ARITH1, 10 for ARITH2 (the
                                             writeback's queue depth of that source)
=============== ============================ =================================================

Elaboration stops (``$error``) if CH > 2, OPQ_DEPTH < 3, FU_LAT < 2, RES_CREDITS < 1,
NLANES is not a power of two >= 2 or EGS_PER_REG is not a power of two.

Ports
-----

Clock ``i_clk`` and synchronous active-low reset ``i_rst_n``. Types from ``pip_pkg`` unless
marked ``valu::`` (``pip_valu_pkg``). Arrays are unpacked.

================== ===== ======================== ==============================================
port               dir   type                     meaning
================== ===== ======================== ==============================================
*issue*
i_iss_valid        in    logic                    instruction offered (scheduler)
o_iss_ready        out   logic                    accepts (registered)
i_iss              in    pip_iss_t                the instruction
*scoreboard*
o_hz_req           out   pip_hz_req_t             hazard check of the micro-op in the hazard
                                                  stage (registered)
o_hz_nxt           out   pip_hz_req_t             look-ahead: the request of the next cycle
i_hz_ok            in    logic                    the check passes (same cycle)
*VRF read*
o_rreq[3]          out   pip_vrf_rreq_t           read request per role (0 vs2, 1 vs1, 2 vd),
                                                  held until granted
i_rgnt[3]          in    logic                    request granted this cycle
i_rrsp[3]          in    pip_vrf_rrsp_t           data, VRF_RD_LAT cycles after the grant
i_v0               in    logic [VLEN-1:0]         flop copy of v0
*functional unit*
o_fu_req[NLANES]   out   valu::pip_fu_req_t       micro-op to lane L (registered)
i_fu_ready         in    logic                    a micro-op may be sent in the next cycle
i_fu_rsp[NLANES]   in    valu::pip_fu_rsp_t       result of lane L, in request order
*writeback*
o_res              out   pip_res_t                result token (registered)
i_res_credit       in    logic                    one result-queue entry freed
*status*
o_idle             out   logic                    nothing held in the sequencer
i_scan_en          in    logic                    scan shift: opens the register bank clock
                                                  gates (default 0)
================== ===== ======================== ==============================================

``i_fu_ready`` lets a shared unit (cluster arbiter, iterative divider) delay a micro-op: high in
cycle a, it allows the alignment stage to fire in cycle a, so that ``o_fu_req`` is valid in
cycle a+1. The VALU never delays, and ARITH0 ties it to 1. It must come from a register of the
functional unit. ``i_fu_rsp[L].valid`` must be equal in all lanes; responses come back in
request order, at any latency of at least one cycle after ``o_fu_req`` (a response to a request
valid in cycle a+1 comes in a+2 or later; the VALU's is fixed at 2 cycles).

Channels in pip_top: ARITH0 drives the VALU lanes with ``i_fu_ready`` = 1. ARITH1 drives the
cluster's multiplier (3 cycles) and divider (iterative) in every lane; its ``i_fu_ready`` is
the register of ``pip_cluster_a1`` and its responses are the multipliers' or the joined
dividers' (:doc:`cluster`, "Divider and ARITH1 control"). ARITH2 drives the FMA and the FP
miscellaneous unit (both 5 cycles); its ``i_fu_ready`` is the scalar port's register, low in
the cycle before a scalar slot of lane 0 (:doc:`cluster`, "Scalar port").

Functional-unit buses (pip_valu_pkg)
------------------------------------

``pip_fu_req_t`` (one per lane, all lanes loaded in the same cycle):

========= ================ ====================================================================
field     width            meaning
========= ================ ====================================================================
valid     1                micro-op present
op        7                unit operation (``pip_valu_op_e`` for ARITH0), from ``pip_dec_t.op``
sew       2                log2 bytes of the micro-op element (see "Micro-op element width")
a_ext     2                vs2 operand shape: 0 full word; r > 0: bits ``[64>>r - 1 : 0]`` hold
                           elements of width ``8 << (sew - r)`` to be extended to ``sew``
b_ext     1                vs1 operand shape: 1: bits [31:0] hold elements of width
                           ``8 << (sew - 1)`` (widening and narrowing second operand)
a, b, c   64 each          vs2, vs1 or scalar/immediate, vd (accumulator; unused by the VALU)
ebit      8                per element: v0 bit (merge select, carry-in, borrow-in)
eact      8                per element: active body element (flags of other elements dropped)
ebase     VL_W             element index of the lane's element 0 (vid.v)
vxrm      2                fixed-point rounding mode
frm       3                floating-point rounding mode (unused by the VALU)
========= ================ ====================================================================

Element e of a lane word at width ``8 << s`` is bits ``[e*(8<<s) +: 8<<s]``; slot e of
``ebit``/``eact`` belongs to it (slots ``>= 8 >> s`` are zero).

``pip_fu_rsp_t`` (one per lane): ``valid``; ``data`` (64 bits; narrowing results packed in
[31:0]); ``ebit`` (8, compare result or carry/borrow-out per element); ``vxsat`` (8, per
element, already restricted to ``eact``); ``fflags`` (5, OR over active elements; 0 from the
VALU).

Instruction classes
-------------------

The sequencer derives everything from ``pip_iss_t``: ``vsew``, ``vl``, ``vstart``, ``vta``,
``vma``, ``vxrm``, ``frm``, ``opa`` and from ``dec``: ``op``, ``vm``, ``vd``, ``vs1``, ``vs2``,
``src1``, ``vs2_rd``, ``vd_rd``, ``vd_mask``, ``vs2_mask``, ``eew_vd``, ``eew_vs2``. The class
follows from the decode fields, so it holds for every channel (ARITH0 ops listed; ARITH1 and
ARITH2 below the table):

====== ====================================== ===================================================
class  rule (ARITH0 ops)                      stepping
====== ====================================== ===================================================
MLOGIC vd and vs2 mask layout (MAND .. MXNOR) one micro-op per mask word (DLEN bits)
MASKD  vd mask layout, vs2 not (MSEQ .. MSGT, one micro-op per source EG; ``8 << vsew`` micro-ops
       MADC, MSBC)                            per destination mask word
NARROW vs2 read, ``eew_vs2 > eew_vd`` (NSRL,  one micro-op per vs2 (2*SEW) EG; two per
       NSRA, NCLIPU, NCLIP)                   destination EG
NORM   all others                             one micro-op per destination EG
====== ====================================== ===================================================

Widening is a NORM instruction with ``eew_vd > vsew`` (WADDU, WADD, WSUBU, WSUB and their .w
forms). The decoder's ``eew_vs1`` is not used: a scalar or vector vs1 is at SEW in every ARITH0,
ARITH1 and ARITH2 op.

The same generic rules give the classes of the other channels: FP compares (MEQ .. MGE, mask
destination, vector vs2) are MASKD at ``vsew``; narrowing conversions (FP_NCVT_*, vs2 at 2*SEW)
are NARROW with the micro-op at the source width and the result in bits [31:0] of each lane;
widening conversions (FP_WCVT_*) and the widening multiplies and FP operations are NORM at
2*SEW with ``a_ext`` = 1 for a vector vs2 at SEW (0 for the .wv/.wf forms) and ``b_ext`` = 1;
every other ARITH1 and ARITH2 op is NORM at SEW.

Micro-op element width ``u`` (log2 bytes): ``eew_vd`` for NORM (``vsew + 1`` when widening),
``eew_vs2`` (``vsew + 1``) for NARROW, ``vsew`` for MASKD. A micro-op covers
``EPE = DLEN_BYTES >> u`` elements (``DLEN`` bits for MLOGIC), elements
``[k*EPE, (k+1)*EPE)`` for micro-op index k (EG index within the operand group).

Operand ratios: ``r2 = u - eew_vs2`` when vs2 is a vector read (1 for widening .vv/.vx, 0 for
the .wv/.wx forms, 1..3 for vzext/vsext vf2/vf4/vf8), else 0; ``r1 = 1`` for widening and
NARROW ops, else 0; destination shift ``dsh`` = 1 (NARROW), ``3 + u`` (MASKD), else 0.

Op-specific rules per channel (everything else follows the generic rules):

========= ==============================================================================
channel   op-specific rules
========= ==============================================================================
ARITH0    v0 as data: MERGE, ADC, SBC, MADC, MSBC; element 0 only: MV_SX; zero-extended
          immediate: SLL, SRL, SRA, SSRL, SSRA, NSRL, NSRA, NCLIPU, NCLIP
ARITH1    FP32 scalar NaN-box check: MUL_FDIV, MUL_FRDIV (.vf); the alignment stage does
          not fire in the cycle after an iterative micro-op (MUL_DIV .. MUL_FSQRT)
ARITH2    v0 as data: FP_MERGE; element 0 only: FP_MV_SF; FP32 scalar NaN-box check:
          every .vf form (FP_MERGE and FP_MV_SF included)
========= ==============================================================================

Micro-op k reads vs2 word ``vs2*EGS_PER_REG + (k >> r2)``, vs1 word
``vs1*EGS_PER_REG + (k >> r1)`` and writes destination word ``vd*EGS_PER_REG + (k >> dsh)``.
A source word shared by several micro-ops (``r > 0``) is read once, by the first micro-op that
uses it, and kept at the head of its queue until the last one; a destination word of several
micro-ops (``dsh > 0``) is written once, by its last micro-op (the *emitting* micro-op).

Body range and special cases:

* Micro-ops run from ``k_lo = vstart >> log2(EPE)`` to ``k_hi = (vl-1) >> log2(EPE)``: only EGs
  that hold body elements. The last micro-op always emits and its token has ``last = 1``.
* vl = 0 or vstart >= vl: one *empty micro-op*: no hazard check, no read, sent to the
  functional unit with ``eact = 0``, and a completion token (``lane_we = 0``, ``last = 1``).
* MV_SX (vmv.s.x) and FP_MV_SF (vfmv.s.f): element 0 only: with vl > 0 and vstart < vl it
  runs as vl = 1, vstart = 0 (RISC-V "V" Vector Extension 1.0, sections 16.1 and 16.2);
  otherwise it is empty.
* MV_NR (vmv<nr>r.v): ``i_iss.vl`` is the evl of the whole-register move; NORM at ``vsew``.
* Scalar (``SRC1_XREG``: ``opa``) and immediate (``SRC1_IMM``: the 5-bit vs1 field) operands
  are truncated or extended to SEW and replicated per element at ``vsew`` in every lane word.
  An FP scalar at SEW 32 (ARITH2 .vf, ARITH1 vfdiv.vf/vfrdiv.vf) whose ``opa[63:32]`` is not all
  ones is not NaN-boxed and is replaced by the canonical NaN ``0x7fc00000`` before the
  replication (RISC-V "V" Vector Extension 1.0, section 10.1); a widening .vf form thus takes
  the checked FP32 scalar in bits [31:0] of ``b`` (``b_ext`` = 1).
  The immediate is zero-extended for SLL, SRL, SRA, SSRL, SSRA, NSRL, NSRA, NCLIPU, NCLIP and
  sign-extended for every other op (RISC-V "V" Vector Extension 1.0, section 10.1).
* Element activity: element i is active when ``vm = 1`` or ``v0[i] = 1``, except for MERGE,
  ADC, SBC, MADC, MSBC and FP_MERGE, where v0 is data and every body element is active.
  ``ebit[i] = v0[i]`` for ADC, SBC and for MADC, MSBC, MERGE, FP_MERGE with ``vm = 0``; 1 for
  MERGE and FP_MERGE with ``vm = 1`` (vmv.v.*, vfmv.v.f); 0 otherwise.
* Old destination (vd stream) is read for a destination word only when the word needs it:
  masked instruction (``vm = 0`` and not a v0-as-data op) with ``vma = 0``; the first
  destination word when vstart is not a multiple of its element count (prestart elements); the
  last destination word when vl is not a multiple of its element count and ``vta = 0`` (never
  for mask destinations, which are tail-agnostic). It is read with the first micro-op of the
  word and consumed by the emitting one. ``dec.vd_rd`` (accumulator, ARITH1/2) reads every
  destination word.

Pipeline and timing
-------------------

Stages (cycle numbers for an instruction accepted in cycle 0, no stalls, micro-op j of the
instruction, ``L`` = functional-unit latency, 2 for the VALU):

===== =========================== ==================================================================
cycle stage                       action
===== =========================== ==================================================================
0     accept                      ``i_iss_valid && o_iss_ready``: descriptor computed and pushed
                                  into the 2-entry instruction queue
1+j   step                        micro-op j formed from the queue head and the step counter,
                                  loaded into the hazard stage
2+j   hazard / launch             ``o_hz_req`` valid; with ``i_hz_ok`` and a credit in each stream
                                  it reads, the micro-op launches: its reads enter the stream
                                  request queues, its descriptor (with the v0 bits of its
                                  elements) enters the micro-op queue
3+j   VRF request                 ``o_rreq[role]`` valid (earliest); held until ``i_rgnt``
g+R   data                        ``i_rrsp[role]`` valid, g = grant cycle, R = ``VRF_RD_LAT``;
                                  into the stream queue
a     align                       all operands the micro-op uses at their queue heads (data may
                                  pass in the cycle it arrives), a result credit if it emits,
                                  ``i_fu_ready``, metadata queue not full, and (ARITH1) no
                                  iterative micro-op fired in cycle a-1: element status formed,
                                  operands aligned, ``o_fu_req`` loaded; earliest a = g+R, or
                                  3+j with no reads
a+1   FU                          ``o_fu_req[L].valid``
a+1+L FU result                   ``i_fu_rsp[L].valid``: result packed, merged, token formed
a+2+L writeback                   ``o_res.valid`` (emitting micro-ops only)
===== =========================== ==================================================================

For a VALU micro-op with vector operands and no bank conflict: hazard check in cycle h, read
request and grant h+1, data h+1+R, ``o_fu_req`` valid h+2+R, ``i_fu_rsp`` h+4+R, ``o_res``
h+5+R (h+8 with ``VRF_RD_LAT`` = 3). With no vector read (vid.v, vmv.v.x): ``o_fu_req`` h+2,
``o_res`` h+5.

Throughput: one micro-op per cycle in every stage. The next instruction's first micro-op
enters the hazard stage in the cycle after the previous instruction's last micro-op (no bubble
between instructions, also for one-micro-op instructions issued every cycle);
``o_iss_ready`` is high while the instruction queue has a free entry.

Instruction acceptance and chaining
-----------------------------------

A channel accepts its next instruction before the previous one has sent its last micro-op:
the instruction queue has two entries, ``o_iss_ready`` is high while one is free (a
register), and the head instruction leaves the queue when its last micro-op enters the hazard
stage. So while instruction A steps (or waits in the hazard stage for its producer), the
scheduler can issue the next instruction B of the channel, and B's first micro-op follows A's
last one with no bubble. The scheduler issues into the channel, not into a separate queue
ahead of it: the queue entry is the per-channel buffer, and an instruction in it already holds
its scoreboard entry, so its hazard checks and its age are those of any executing instruction.

Dependent start (the consumer's first operand read request of an EG, counted from the
producer's VRF write of that EG). With the consumer's micro-op for that EG waiting in the
hazard stage when the producer writes in cycle w, the check passes in w+1 (the scoreboard sees
the write progress of w from w+1) and the read request is presented in w+2: 2 cycles. With the
consumer accepted in cycle u (its unit handshake), its first micro-op is in the hazard stage
in u+2 and its read request is presented in u+3 at the earliest, so the dependent start is at
most 3 cycles whenever the consumer is accepted no later than the producer's first write
(u <= w); a consumer accepted later starts ``u + 3 - w`` cycles after the write, which no
channel design can shorten, because its instruction was not there. The scheduler hands an
instruction to its channel one cycle after the IB handshake (:doc:`sched`, "Issue"), so
``u`` is bounded by the issue of the instructions ahead of it and by scoreboard entries.
Every channel (ARITH0, ARITH1, ARITH2) is the same module with the same queue and hazard
stage, so the figures are the same for vadd.vx, vmul.vx and vfmul.vf consumers once they are
issued. Measured in the chained vle32/consumer/vse32 loop (:doc:`sched`, "Issue into the
channels and chaining"): 2 cycles for vfmul.vf and vadd.vx; vmul.vx 2 cycles while it is
issued before its load's first write and up to 7 cycles in the iterations where the full
scoreboard issues it later.

Hazard stage
------------

``o_hz_req`` is driven from the hazard-stage register: ``valid`` while a non-empty micro-op is
held; ``sb_id``; ``rd_valid[role]`` for each read this micro-op issues (vs2, vs1, vd) with
``rd_word[role]``; ``wr_valid = 1`` and ``wr_word`` = its destination word (every micro-op of
a word repeats the check). ``i_hz_ok`` is expected in the same cycle; it answers ``o_hz_req``
against the scoreboard state registered at the end of the previous cycle.

``o_hz_nxt`` is the look-ahead request: in cycle c, the request ``o_hz_req`` will show in c+1,
formed from the input of the hazard-stage register. When the stage advances in c (it is empty,
or its micro-op launches) it is the micro-op stepped from the queue head (``valid`` low when
the queue is empty or the head's body is empty), else the current request. The scheduler
checks it one cycle ahead and answers ``i_hz_ok`` in c+1 from a register (:doc:`sched`,
"Same-cycle and look-ahead ports"), with the same value as a same-cycle answer to
``o_hz_req``, so the sequencer's timing does not change. The step fields come from registers
(queue head, step counter); only the select depends on ``i_hz_ok`` through the launch, so the
path from ``i_hz_ok`` to ``o_hz_nxt`` is the launch AND and a two-input multiplexer per request
bit. An assertion checks ``o_hz_req`` against the previous cycle's ``o_hz_nxt``. The unit
benches (``dv/tests/seq``, ``dv/tests/seq_cluster``) answer ``o_hz_req`` in the same cycle and
leave ``o_hz_nxt`` unused. The request is held unchanged until the micro-op
launches; a micro-op that has passed the check launches in that cycle unless a stream it reads
has no credit or the micro-op queue is full, and then repeats the check next cycle (the
conditions are monotonic). ``i_v0`` is sampled in the launch cycle; the scoreboard's v0 rule
keeps it stable for the instruction.

Operand streams
---------------

Each role has a stream (``pip_seq_opq``): launch credits and a request queue of ``OPQ_DEPTH``
entries, data credits and a data queue of D(role) entries. A launch takes one launch credit per
stream it reads and pushes the request; ``o_rreq`` shows the oldest request (``valid``,
``sb_id``, ``role``, ``word``) while the stream holds a data credit, until ``i_rgnt``; the
grant takes the data credit; ``i_rrsp.valid`` ``VRF_RD_LAT`` cycles after each grant pushes the
data; the alignment stage pops it (fall-through: data can be used in its arrival cycle) and
returns both credits. Data without an outstanding grant, a push into a full queue and a credit
underflow are assertion errors. ``o_rreq.valid`` is the AND of two registers (request queue not
empty, data credit held), so it stays stable until its grant: data credits only come back while
a request waits.

**Launch credits: read loop plus skew.** A credit taken at a launch in cycle l is free again for
a launch in l + ``VRF_RD_LAT`` + 2 + s (request visible and granted in l+1 at the earliest, data
in l+1+``VRF_RD_LAT``, popped on arrival, the credit counted back at the end of that cycle; s:
the cycles the stream falls behind or waits for the other streams of its micro-op). Streams of
one micro-op that start in the same bank skew by one cycle per conflict: the VRF arbiter grants
one read per bank and cycle and breaks equal ages by requester index, vs2 before vs1 before vd
(:doc:`vrf`), and after the first conflict the streams run conflict-free (consecutive EGs rotate
through the banks). The stream granted first then waits as data at its queue head, the ones
granted later wait as requests behind their own older requests; both hold launch credits, so
every stream needs ``OPQ_DEPTH = VRF_RD_LAT + 2 + 2`` = 7 (three streams in one bank). The
micro-op queue, pushed at launch and popped at the alignment stage, has the same loop and
depth.

**Data credits: data wait only.** A data credit taken at the grant in cycle g is free again in
g + ``VRF_RD_LAT`` + 1 + w, with w the cycles the data waits at the head, so
``D = VRF_RD_LAT + 1 + w`` sustains one read per cycle. The wait w per stream, with g the first
grant of the micro-op:

================================== ============= ==================================
banks of vs2, vs1, vd              grants        data wait w (vs2, vs1, vd)
================================== ============= ==================================
all three in one bank              g, g+1, g+2   2, 1, 0
vs2 and vs1 in one bank, vd apart  g, g+1, g     1, 0, 1
vs2 and vd in one bank, vs1 apart  g, g, g+1     1, 1, 0
vs1 and vd in one bank, vs2 apart  g, g, g+1     1, 1, 0
================================== ============= ==================================

So ``D(vs2) = VRF_RD_LAT + 3`` = 6 and ``D(vs1) = D(vd) = VRF_RD_LAT + 2`` = 5 (7 each before the
data credits). A wait beyond these (an older instruction of another channel on the same bank or
on the shared vd port, or an alignment stage that cannot fire) holds the stream's next request
until the data leaves; the bank or port is then busy with older work, or the channel is
stalled, at any depth.

Alignment stage
---------------

Per lane L (``N = NLANES``; the source EG viewed as chunks of ``64 >> r`` bits):

* ``a``: r2 = 0: vs2 lane word L. r2 > 0: chunk ``q*N + L`` with ``q = k mod 2^r2`` (the q-th
  ``1/2^r2`` of the source EG), in the low bits; ``a_ext = r2``.
* ``b``: vector vs1: r1 = 0: lane word L; r1 = 1: 32-bit chunk ``(k mod 2)*N + L``,
  ``b_ext = 1``. Scalar or immediate: the replicated 64-bit pattern (``b_ext = r1``).
* ``c``: vd lane word L (zero when not read).
* ``ebit``/``eact``: micro-op element slots ``[L*n, (L+1)*n)``, ``n = 8 >> u``.
  ``ebase = k*EPE + L*n``.

Mask-logical micro-ops pass vs2 and vs1 words unchanged (``sew`` is don't-care). The old
destination word goes with the micro-op's metadata to the result stage.

Result stage and byte enables
-----------------------------

Per element of the micro-op: *prestart* (index < vstart), *body* ([vstart, vl)), *tail*
(>= vl, including elements past VLMAX of fractional LMUL); body elements are *active* or
*inactive*. Each element becomes new (``be_new``), ones (``be_one``) or old:

=============== ============== ====================================
element         vector dest    mask destination (per bit)
=============== ============== ====================================
prestart        old            old
body, active    new            result bit
body, inactive  ones if vma,   1 if vma, else old
                else old
tail            ones if vta,   1 (always tail-agnostic)
                else old
=============== ============== ====================================

* NORM: ``data`` = the lane words; ``be_new``/``be_one`` per byte from the element of the byte
  at width u; ``old`` = old destination. One token per micro-op.
* NARROW: lane L's 32-bit result goes to 32-bit chunk ``h*N + L`` of the destination EG
  (``h = k mod 2``, half h); its bytes take the status of their elements. The half of the first
  micro-op of a word is combined with the second; if the word's first micro-op has h = 1 the
  lower half is prestart (old); if the last has h = 0 the upper half is tail. One token per
  destination word.
* MASKD: lane L's ``ebit[n-1:0]`` are bits ``[L*n, (L+1)*n)`` of the micro-op's EPE result bits,
  placed at bits ``[(k mod 2^dsh)*EPE +: EPE]`` of the mask word. Bits below the first
  micro-op of the instruction are prestart (old), bits above the last are tail (1). The
  sequencer merges the word bit by bit (with old) and sends it with ``be_new`` all ones.
  The placement has no shifter: bit i of the mask word belongs to chunk ``i >> log2(EPE)``
  and takes bit ``i mod EPE`` of the micro-op, fixed wires at each of the four element
  widths, so every bit selects among four widths (the micro-op's ``u``) and then between the
  micro-op (its chunk is ``seg``, decoded once into a one-hot and a thermometer over the
  ``2^UOP_K_W`` chunks ``seg`` can name) and the word accumulated so far. The accumulator
  keeps two bits per mask bit: *keep old* (prestart bits and inactive bits with ``vma = 0``)
  and the *value* otherwise (the result bit of an active element, 1 for agnostic and tail
  bits); the emitting micro-op takes the old destination bit where *keep old* is set. This
  is the table above in another encoding (new: value = result; ones: value = 1; old: keep).
* MLOGIC: the lane words are the result bits; bits below vstart are old, bits at or above vl
  are 1; merged as for MASKD.
* The sequencer applies the merge rule itself, per byte for NORM and NARROW (``be_new`` byte:
  the result, ``be_one`` byte: ones, else the old destination) and per bit for MASKD and
  MLOGIC, and sends the merged word with ``be_new`` all ones, ``be_one = 0`` and ``old = 0``.
  The writeback's merge then takes every byte from ``data``; the output register holds only
  the merged word, ``sb_id``, ``word``, one write flag, ``last`` and the flags (no register
  for the old word or the byte enables).
* Each channel builds only the modes its operations produce (see "Instruction classes"):
  ARITH0 all four; ARITH1 NORM only (no ARITH1 operation has a mask destination or a vs2
  wider than its destination); ARITH2 NORM, NARROW (the narrowing conversions) and MASKD (the
  FP compares), no MLOGIC. The placement, accumulators and merge of the other modes are not
  built; a micro-op of a mode its channel does not build is an assertion error.
* ``lane_we`` is all ones for every written word (whole-word writes, as the reference model
  makes them; a word whose bytes all stay old is still written). A completion token has
  ``lane_we = 0``, ``be_new = be_one = 0``.
* ``vxsat`` of a token: OR of ``i_fu_rsp[L].vxsat`` of the micro-ops it covers; ``fflags``
  likewise; ``xres = 0``.

Examples (Edge-DSP, DLEN = 256):

1. vadd.vv SEW=32, LMUL=1, vl=13, vstart=0, vm=0, vma=1, vta=0: micro-ops k=0 (elements 0..7)
   and k=1 (8..15). k=1: elements 8..12 body, 13..15 tail; old vd read for k=1 only. Bytes of
   active elements new, of inactive elements ones; bytes 20..31 (elements 13..15) old.
2. vmseq.vv SEW=16, vl=40, vstart=3, vm=0, vma=0: micro-ops k=0..2 (16 elements each), one
   mask word, old read with k=0, token with k=2: bits 0..2 old, active bits 3..39 the result,
   inactive ones old, bits 40..255 one.
3. vnsrl.wv SEW=8 (u = 16 bits), vl=20, vstart=0, vta=1: k=0 (wide elements 0..15, half 0) and
   k=1 (16..31, half 1) build destination word 0; token with k=1: bytes 0..19 new, 20..31 ones.
4. vwadd.vv SEW=16 (u = 32 bits), LMUL=1: destination EG j reads vs2/vs1 word ``j >> 1``
   (read with j even, kept until j odd); lane L gets 32-bit chunk ``(j mod 2)*4 + L``.

Credits and completion
----------------------

A result credit (``pip_credit_cnt``, ``RES_CREDITS``, refilled one per ``i_res_credit``) is
taken when an emitting micro-op enters the functional unit (alignment stage), so the
functional-unit pipeline and the result stage never stall. A credit taken in cycle a can be
taken again ``L + 3 + W`` cycles later, where W is the writeback's delay from ``o_res.valid``
to ``i_res_credit``; one micro-op per cycle needs ``RES_CREDITS >= L + 3 + W``: with W = 2, 7
for the VALU, 8 for the 3-cycle multiplier and 10 for the 5-cycle ARITH2 units. The defaults
``resq_depth(CH)`` (7, 8, 10) are exactly these loops (:doc:`wb`, "Result queues and
credits"). An iterative ARITH1 micro-op holds its channel until
its response, so its credit loop does not limit throughput.

Ordering: tokens of an instruction leave in element order and after every token of older
instructions of the channel. The writeback retires instructions from their ``last`` tokens.

Queue storage
-------------

Queues of one sequencer, their depth and what each entry holds (``VRF_RD_LAT`` = 3; bits at
Sensor-Hub / Edge-DSP). Each queue holds what its one consumer reads, once:

=================== ======================== ===================================== ===========
queue               depth                    entry                                 bits
=================== ======================== ===================================== ===========
vs2 data            ``VRF_RD_LAT + 3`` = 6   one EG                                128 / 256
vs1, vd data        ``VRF_RD_LAT + 2`` = 5   one EG                                128 / 256
stream requests     ``OPQ_DEPTH`` = 7        ``sb_id``, word                       8 / 9
micro-op queue      ``OPQ_DEPTH`` = 7        ``pip_seq_exe_t`` (``pip_seq_ctrl``): 153 / 175
                                             the step fields, the scalar, and of
                                             the element status only the v0 bit
                                             of each element
metadata queue      ``FU_LAT + 1``           ``pip_seq_md_t``: result-stage fields 196 / 360
                                             and the old destination EG
result register     1                        merged EG, ``sb_id``, word, write     139-144 /
                                             flag, ``last``, the channel's flags   268-273
=================== ======================== ===================================== ===========

The micro-op queue keeps one v0 bit per element (``DLEN_BYTES`` bits) with ``mask_en``,
``ebit_mode`` and ``vma``; the element status (new, ones, ebit, eact: four sets of
``DLEN_BYTES`` bits, of which new and eact are equal; stored, they would make the entry 197 /
267 bits) is formed from them and the body range
``[lo_c, hi_c)`` at the alignment stage (``pip_seq_elem``), where the lane requests take ebit
and eact and the metadata queue takes new and ones. ``i_v0`` is still sampled at launch, so
the scoreboard's v0 rule is unchanged. The logic moved is comparisons of the element index
with ``lo_c`` and ``hi_c`` and AND/OR gates, beside the operand alignment multiplexers of the
same stage and not behind them.

**Metadata queue: the response loop.** An entry is pushed when the alignment stage fires in
cycle a and popped by the micro-op's response in a + 1 + L (L = the unit's latency, at most
``FU_LAT`` for the pipelined units). A micro-op can fire in every cycle, so at a push the
entries of the FU_LAT earlier fires are still in flight and the oldest of them may be popped
in the same cycle: ``FU_LAT + 1`` entries cover the loop when the queue takes a push in the
cycle its head is popped. ``pip_seq_mdq`` does: it is ready while it holds fewer than
``FU_LAT + 1`` entries or its head is popped in this cycle (the response valid enters the
alignment stage's fire condition through one OR gate). An iterative ARITH1 micro-op keeps
``i_fu_ready`` low until its response, so it adds no entry; a unit that answers later than
``FU_LAT`` while ``i_fu_ready`` stays high is held off by the queue's ready, not lost.

Its body is ``FU_LAT`` words in the two-port RAM wrapper ``pip_ram_1r1w`` and its head is the
wrapper's read register: every push writes the body, and the oldest body word is read into the
head when the head is empty or popped. A word pushed in cycle a is the head from a+2 at the
earliest, and its response comes in a+2 or later (see "Functional-unit buses"); after a pop
in cycle p the next word is read in p and is the head in p+1, so back-to-back responses find
their metadata. The result stage thus reads the metadata from a register, not through a read
multiplexer. The largest body, ARITH2's at Edge-DSP (5 words of 360 bits, 15 % of the eight
fakeregfile_32x46 it would take), is below the fill at which the wrapper's rule (the
common-cells specification, "Flop or macro") uses a macro, so the wrapper builds it from flops
(MBIST port tied off; elaboration stops if the rule would give a body macros).

The other queues stay in ``pip_fifo`` (pointer-addressed flop entries, no shift path): the data
queues are fall-through, so an operand can be used in its arrival cycle, and the micro-op queue
is popped as early as the cycle after its push (micro-ops without reads), which a RAM read
register cannot serve without a bypass register; below the macro threshold a wrapper body
would be the same flop array and read multiplexer plus that register.

Register bank clock gates
-------------------------

The rule of the cluster specification, "Register bank clock gates", applied to the sequencer:
each datapath register bank that shares one load condition loads on its own gated copy of
``i_clk`` (``pip_icg``) whose enable is that condition, instead of an enable multiplexer per bit
(the kit has no enable flop). The banks: the hazard stage's descriptor (``s_ins_r``, enable
``load`` of a fresh instruction) and step (``s_step_r``, ``load``) in ``pip_seq_ctrl``; the lane
request registers of all lanes (one gate, ``fire``) in ``pip_seq_align``; in ``pip_seq_res`` the
accumulator data (a NARROW or MASKD response), the NARROW byte enables, the MASKD keep bits and
the result register's fields (``tok_v``). Valid flags, counters, pointers, credits and the other
control state stay on ``i_clk``; the queue bodies are the common cells' (``pip_fifo``,
``pip_ram_1r1w``) and unchanged. The gate's latch samples the enable while the clock is low, so
an enable valid before the rising edge loads the bank on that edge, as the enable did:
behaviour and latency are unchanged. ``i_scan_en`` (in, ``logic``, 0 when not connected) opens
every gate; pip_top connects it to the scan enable. While it is high the banks load outside
their enables, so the sequencer's assertions are disabled by it as by reset (integration guide,
"DFT").

Reset, flush, idle
------------------

Reset empties every queue and stage, restores the credits (result: RES_CREDITS, streams:
OPQ_DEPTH) and clears the step counter. The sequencer holds only committed instructions: there
is no kill input. ``o_idle`` is high when the instruction queue, hazard stage, stream queues,
micro-op queue, metadata queue, FU request register and ``o_res`` register are all empty
(result credits outstanding in the writeback do not count).

Assertions
----------

Issued instruction belongs to unit CH; ``o_hz_req`` and ``o_rreq`` stable until accepted or
granted; stream data only ``VRF_RD_LAT`` cycles after a grant; no queue overflow (credit errors); FU
responses equal in all lanes and only with an entry in the metadata queue; metadata queue
push only while ready, pop only while valid, counts consistent; result mode built in the
channel; result credit underflow or overflow; no fire in the cycle after an iterative ARITH1
micro-op; controls never unknown after reset.

Status
------

Register bank clock gates (see that section), run at both configurations on this RTL: Verilator
``-Wall`` lint of ``pip_top`` and of ``pip_seq`` alone and slang lint of ``pip_top``: clean;
``dv/tests/seq`` (4 tests) and ``dv/tests/seq_cluster`` (13 tests) pass; the top-level bench at
Sensor-Hub ``--test '*/top_vpu/rand*'`` (25 tests) passes. A planted fault in a copy of the tree
(the hazard stage's step gate enabled by the instruction queue's head valid, one stage before
its load) failed ``seq/random_s1`` and ``random_s2`` (the design's hazard-request stability
assertion). ``make elab`` at both configurations: no latch but the clock gates', no loop,
undriven or multiply driven net. ``make synth`` was not run on this RTL; the cells and flops
saved are not measured.

Run at both configurations on this RTL (mask placement without shifters, v0 bits in the
micro-op queue, ``pip_seq_mdq``, result modes per channel): ``make lint`` (Verilator ``-Wall``,
slang, Verible format), ``make elab``, Verilator ``-Wall`` lint of ``pip_seq`` alone with CH =
0, 1 and 2, the ARITH0 unit bench ``dv/tests/seq`` (4 tests) and the cluster-channel bench
``dv/tests/seq_cluster`` (13 tests, among them the ARITH1 and ARITH2 latency and
one-micro-op-per-cycle throughput checks) all pass; the top-level bench ``dv/tests/top_vpu`` at
Sensor-Hub (directed, rand_s1, rand_s2, rand_mem, flush_random, reset_traffic,
rand_cluster_mix, quiesce_disp) passes, and so does the same list at Edge-DSP with the
benchmarks, whose figures stay: bench_vadd 1.00 EG per cycle, bench_chain, bench_chain_vadd and
bench_chain_vmul 0.94 of the port bound with the dependent start 2 cycles, bench_vfmacc 8.0
FMAs per cycle (13 tests). A planted fault in a copy of the tree (the mask result's keep-old bit ignoring
the agnostic elements) failed ``seq/random_s1`` with 1,030 mismatches. The benches take the
read latency from
the package (``seq_vrf_rd``, shared with the cluster-channel and PERM benches, as is the token
check ``seq_tok``). ``make synth`` was not run on this RTL; a generic-gate estimate of the
change is in :doc:`syn`, "Sequencer and host interface storage". The launch-enable timing
below was measured on an earlier version.

Timing of the launch enable: in a measurement wrapper outside the suite (pip_sched,
pip_vrf_ctrl and ``pip_seq #(0)`` connected as in pip_top, the flow of :doc:`syn`,
``VRF_RD_LAT`` = 3), the path from the hazard-request register through the scheduler's hazard
check and ``i_hz_ok`` into the micro-op queue has +1,059 ps at the slow corner, and the path
from a stream's request queue through the VRF arbiter and ``i_rgnt`` into the stream queues
+1,079 ps. The alignment fire (stream data valid to the lane request register enables) was not
looked at separately; no path of the wrapper has less than +1,044 ps between registers.

Not built
---------

The ``xres`` scalar result is always 0 (no ARITH0, ARITH1 or ARITH2 op produces one).
