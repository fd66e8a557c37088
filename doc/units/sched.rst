Scheduler (pip_sched)
=====================

``pip_sched`` issues committed, resolved instructions from the instruction buffer (IB) to their
unit in program order, at most one per cycle, and keeps the scoreboard of the instructions in
execution: eight entries allocated and freed in order, each with the word ranges and progress
pointers of its destination and sources. Its hazard-check ports answer every micro-op
requester, in the cycle of the request, whether the micro-op may proceed under the RAW, WAR,
WAW and v0 rules of :doc:`../architecture` (section "Scoreboard and chaining"). It has no kill
logic: only committed instructions reach it.

Source files (``rtl/sched/sched.f``, in compile order):

==================== =============================================================
module               function
==================== =============================================================
pip_sched_pkg        key shifts and order keys of segment accesses (``f_key``)
pip_sched_range      word range of one operand (combinational)
pip_sched_issue      IB handshake, issue buffer (pip_skid), ranges, issue stalls
pip_sched_sb         scoreboard state: allocation, age matrix, progress, retirement
pip_sched_hz         one hazard-check port (combinational)
pip_sched_ixq        index query: RAW of a read without a scoreboard entry (registered)
pip_sched            top: the above, NHZ hazard ports, stall event register
==================== =============================================================

Conventions
-----------

- Clock ``i_clk``, rising edge; reset ``i_rst_n`` synchronous, active low. "Cycle t" is the
  clock period ending with rising edge t; a register loaded "at the end of t" shows its new
  value in cycle t+1.
- A handshake happens in a cycle where valid and ready are both high.
- ``W = VRF_WORD_W`` is the width of a VRF word address (6 at Edge-DSP, 5 at Sensor-Hub);
  ``EGS = EGS_PER_REG`` (2 and 1); ``S = log2(DLEN_BYTES)`` (5 and 4).
- Entry numbers are ``0 .. SB_DEPTH-1`` (``SB_DEPTH`` = 8); ``sb_id`` names an entry.

Ports
-----

Ports are those of :doc:`../architecture` section "Unit boundaries". Arrays are unpacked.

===================== ===== ============== ===================================================
port                  dir   type           meaning
===================== ===== ============== ===================================================
*IB (issue source)*
i_iss_valid           in    logic          oldest IB entry committed and resolved
i_iss_tag             in    pip_tag_t      its IB tag
i_iss_ent             in    pip_ibent_t    its dispatch snapshot and decoded fields
i_iss_vl              in    pip_vl_t       effective vl: evl of whole-register and mask
                                           accesses, trimmed to the trap element if partial
i_iss_partial         in    logic          trapped instruction: elements [vstart, vl) only
o_iss_ready           out   logic          the scheduler takes the entry in this cycle
i_ib_wait             in    logic          oldest entry present but not committed/resolved
*Units*
o_unit_valid[NUNITS]  out   logic          issue valid, one-hot by ``pip_unit_e``
i_unit_ready[NUNITS]  in    logic          unit accepts an issue in this cycle
o_iss                 out   pip_iss_t      issue payload, common to all units
o_alloc               out   pip_alloc_t    allocation broadcast (sb_id, tag, xres)
*Hazard checks*
i_hz_req[NHZ]         in    pip_hz_req_t   one micro-op check per port and cycle
i_hz_nxt[NHZ]         in    pip_hz_req_t   look-ahead ports: the request of the next cycle
o_hz_ok[NHZ]          out   logic          the micro-op may proceed (same cycle; a flop
                                           output on a look-ahead port)
*Index query*
i_ixq_valid           in    logic          the LSU asks for an index word (a register)
i_ixq_word            in    pip_word_t     the word
o_ixq_wait            out   logic          in the next cycle (flop): a live entry still
                                           has to write the word
*Progress*
i_rprog[NRQ]          in    pip_rprog_t    granted VRF reads, one per requester
i_rprog_nosb[NRQ]     in    logic          the read progress of requester q names no
                                           scoreboard entry: it is ignored
i_wprog[NWCH]         in    pip_wprog_t    VRF writes and completion tokens per channel
*Retirement*
i_retire_valid        in    logic          the head entry retires (from the writeback)
i_retire_sb           in    pip_sbid_t     its sb_id (always the head)
*Status*
o_sb_head             out   pip_sbid_t     oldest entry (valid when not empty)
o_sb_empty            out   logic          no entry allocated
o_stall               out   pip_stall_t    stall events of the previous cycle
===================== ===== ============== ===================================================

Hazard port numbering is ``HZ_*`` of ``pip_pkg`` (ARITH0, ARITH1, ARITH2, PERM, LSU load
write, LSU store/index read); the ports are identical, so the numbering only matters for the
integrator.

Parameter ``HZ_AHEAD`` (``logic [NHZ-1:0]``, bit p = port ``HZ_*`` p): the look-ahead ports
(see "Hazard check"). Default and pip_top: ARITH0, ARITH1, ARITH2 and PERM, whose sequencers
and step generator present the look-ahead request (:doc:`seq`, "Hazard stage"; :doc:`perm`,
"Hazards"). The LSU's two ports (``HZ_LSU_LD``, ``HZ_LSU_ST``) stay same-cycle ports:
``pip_lsu_ld`` and ``pip_lsu_st`` present no look-ahead request (not built in the LSU, whose
load and store paths are being reworked), and pip_top ties their ``i_hz_nxt`` to zero.

Issue
-----

Structure. The IB handshake feeds a two-entry issue buffer (the common ``pip_skid``: an output
register and a skid register) whose output register drives ``o_iss`` and, decoded by
``o_iss.dec.unit``, ``o_unit_valid``. In the same cycle the operand ranges of the entry are
computed from ``i_iss_ent`` and ``i_iss_vl`` and registered with the allocation.

Conditions. The IB entry is taken (``o_iss_ready`` high) when a scoreboard entry is free and
the skid register of the issue buffer is empty::

  o_iss_ready = !sb_full && !skid_valid

Both terms are registers: ``o_iss_ready`` depends neither on ``i_unit_ready`` nor on
``i_iss_valid`` or the IB payload. ``sb_full`` means eight entries allocated at the end of the
previous cycle; an entry freed by a retirement in cycle t can be allocated from cycle t+1. An
instruction waiting in the issue buffer already holds its scoreboard entry (at most two do).
The unit handshake is ``o_unit_valid[u] && i_unit_ready[u]``; ``o_unit_valid`` and ``o_iss``
stay constant until it happens.

Cycle timing of one instruction A taken from the IB in cycle t:

===== ======================================================================================
cycle event
===== ======================================================================================
t     ``i_iss_valid && o_iss_ready``: the IB frees its entry. A gets entry ``sb_id = tail``;
      at the end of t the entry is allocated (``o_sb_empty`` low from t+1, the tail
      advances), A enters the issue buffer and its ranges are registered.
t+1   ``o_alloc.valid`` is high in this cycle only, with A's sb_id, tag, xres and partial.
      A's ranges and pointers are loaded into its entry at the end of t+1.
t+1   If the buffer's output register was empty or taken in cycle t, ``o_unit_valid[u]`` is
      high for A's unit ``u = dec.unit`` and ``o_iss`` holds A from t+1; otherwise A follows
      the older instruction, one cycle after that one's unit handshake.
t+2   A's entry is visible to the hazard checks and accepts progress. This is the earliest
      cycle in which A's unit can present a (registered) hazard request.
===== ======================================================================================

Issue latency is one cycle (IB handshake to ``o_unit_valid``). While units are ready,
instructions issue back to back, one per cycle. When the output stalls, one more instruction
is taken into the skid register and ``o_iss_ready`` is low from the next cycle until the
output moves on; the unit side still sees one instruction per cycle once it is ready again.

The payload ``o_iss``: ``sb_id`` (allocated entry), ``tag = i_iss_tag``, ``pc``, ``dec``,
``opa``, ``opb``, ``vstart``, ``vxrm``, ``frm`` from the entry, ``vl = i_iss_vl``,
``vsew``/``vlmul``/``vma`` from the entry's vtype, ``vta = vtype.vta && !i_iss_partial``,
``partial = i_iss_partial``. ``o_alloc`` = (valid, ``sb_id``, ``tag``, ``dec.xres``,
``partial = i_iss_partial``).

The range computation is on the path from the IB's outputs to the scheduler's registers (one
VL_W-bit decrement, a shift, a clamp compare and a VRF_WORD_W-bit add for ``hi``, a shift for
``lo``); the IB should present its head entry from registers.

Issue into the channels and chaining
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every channel takes the next instruction before the previous one has sent its last micro-op:
the arithmetic sequencers have a two-entry instruction queue behind ``i_unit_ready``
(:doc:`seq`, "Instruction acceptance and chaining"), the permute unit and the LSU queues of
their own. The scheduler therefore issues a consumer as soon as it is the oldest instruction
in the IB, a scoreboard entry is free and its channel's queue has room; it never waits for
the consumer's producer. The issue conditions are the same for every unit, so a consumer in
ARITH0, ARITH1 or ARITH2 is issued at the same time. Once issued, its micro-ops wait for the
producer's EGs in the sequencer's hazard stage and start two cycles after each write.

The two conditions that can hold a consumer back are both on instructions ahead of it in
program order: a full scoreboard (eight instructions issued and not retired; an entry is
freed only when its instruction retires in order) and the queue of an older instruction's
unit. A store holds its entry until its last W beat is sent, not until its write responses
(``pip_lsu``, "Completion"), so the memory's write latency does not hold scoreboard entries;
a loop whose stores held their entries until the write responses would fill the scoreboard,
and the consumer would then issue when the oldest store retires, its dependent start set by
that retirement, not by the chaining rules.

Measured (Edge-DSP, ``make test CONFIG=edge_dsp BENCH=top_vpu``, tests ``bench_chain``,
``bench_chain_vadd``, ``bench_chain_vmul``: the vle32.v / <consumer> / vse32.v loop at SEW 32,
LMUL 8, 32 iterations, read data 40 cycles after each AR handshake and each write response 40
cycles after its burst's last W beat, loads and stores on pages that do not overlap; figures
over iterations 4 to 27 whenever the consumer was issued):

=========== ========= =================== ==============================================
consumer    channel   dependent start     port fraction (cycles per iteration)
=========== ========= =================== ==============================================
vfmul.vf    ARITH2    2 cycles            0.941 (about 17)
vadd.vx     ARITH0    2 cycles            0.941 (about 17)
vmul.vx     ARITH1    2 cycles            0.889 (about 18)
=========== ========= =================== ==============================================

Every steady-state consumer is issued before its load's first EG write, so it starts 2 cycles
after it. With stores completing at their last write response (the same memory), the loop
ran at 0.554 of the port bound and every third consumer was issued 41 cycles after its
load's first write: the eight entries covered about 2.7 iterations of a store's issue, data
reads, W beats and 40-cycle write latency.

Scoreboard entry
----------------

Each entry holds (registered): allocated, done, a write range (valid, ``wr_lo``, ``wr_hi``,
``wr_ptr``), for each role r of ``ROLE_VS2``, ``ROLE_VS1``, ``ROLE_VS3`` a read range (valid,
in-order flag, ``rd_lo[r]``, ``rd_hi[r]``, ``rd_ptr[r]``), the flags reads-v0 and
writes-v0, and the key shift ``fg_k`` of a segment access (one-hot over 0 .. ``K_MAX``; see
"Segment accesses" below). Word addresses are absolute VRF words (``register * EGS + eg``);
pointers are ``W+1`` bits wide and give the key of the next word not yet written/read (the
word itself for k = 0; ``hi + 1`` once the last word is done).

Operand fields. Each range is taken from the decoded fields of ``pip_dec_t`` only (the
scheduler does not look at opcodes):

=========== ====================== ======== ======== ========= ======== =============
range       valid if               register EEW      mask      EMUL     order
=========== ====================== ======== ======== ========= ======== =============
write       ``vd_wr``              vd       eew_vd   vd_mask   emul_vd  in order
ROLE_VS2    ``vs2_rd``             vs2      eew_vs2  vs2_mask  emul_vs2 ``!nonseq_vs2``
ROLE_VS1    ``src1 == SRC1_VREG``  vs1      eew_vs1  vs1_mask  emul_vs1 ``!nonseq_vs1``
ROLE_VS3    ``vd_rd``              vd       eew_vd   vd_mask   emul_vd  in order
=========== ====================== ======== ======== ========= ======== =============

The index operand of an indexed access is described by the vs2 fields (``vs2``, ``eew_vs2``,
``emul_vs2``, ``vs2_rd = 1``, ``nonseq_vs2 = 1``; memory instructions have ``src1 =
SRC1_XREG``, the base address): it is the read range of role ``ROLE_VS2``, out of order, so it
covers the whole index group from the entry's loading until the instruction is done, and every
younger writer of a word of the group waits for that (WAR). The LSU reads the index register
before the instruction is issued (LSU specification, "Index reader"), so those reads report no
progress (``i_rprog_nosb``, below).

Range of an in-order operand (write range, and read ranges whose order is in order). With
``x << e`` a left shift, ``G`` the operand's group size in words minus one
(``EGS - 1`` for a mask-layout operand or a fractional EMUL, else ``(EGS << EMUL) - 1``),
``off(i) = min((i << eew) >> S, G)`` for element layouts and ``off(i) = min(i >> log2(DLEN),
G)`` for mask layouts (one bit per element)::

  lo = reg * EGS
  hi = reg * EGS + off(vl - 1)
  valid = operand valid && vl != 0 && vstart < vl

``lo`` is the first word of the group, not the word of element vstart: a single operand (the
destination of vmv.s.x and vfmv.s.f, the scalar operand and result of a reduction) is element
0, which the instruction accesses whatever vstart is (RISC-V "V" Vector Extension 1.0, section
16.1), and the decoder gives it the fields of a one-register operand. For every other operand
the first access is at or above the word of element vstart and moves the pointer past the
prestart words, so a younger access to a prestart word waits at most until that first access
(vstart > 0 is normally seen only when a trapped instruction is resumed). The clamp to the
group only matters for operands whose elements do not follow vl (single operands,
``emul = 0``); for every other operand the unclamped value is already inside the group.
Whole-register and mask memory accesses carry their evl in ``i_iss_vl`` and their EMUL (number
of registers) in the emul field.

Segment accesses (a memory instruction with ``mem_nf != 0`` that is not a whole-register
access; ``nf = mem_nf``, ``NF = nf + 1``): the write range of a load and the ``ROLE_VS3`` range
of a store cover all NF field groups, one contiguous range of at most 8 registers (decoder rule
8): ``hi = reg * EGS + (nf << k) + off(vl - 1)``, with ``G' = G + 1 = 2^k`` the words of one
field group (``pip_sched_range``, input ``i_nf``). Field group f is the register group
``vd + f * max(1, EMUL)``: its EG j is word ``lo + f * G' + j``. The LSU writes (loads) or reads
(stores) such an instruction's words in (EG, field) order (LSU specification, "Segment
accesses", "Load EG order" and "Store interleave"): for j = j0 .., inside each j the fields f
= 0 .. nf. So when the LSU has reported EG j of field f, the words it has written (read) are
exactly those of the EGs below j in every field group and those of EG j in field groups 0 .. f.
A plain counter per field group is not needed: these words are the ones at or below the last
reported word in (EG, field) order, and that order is the order of a rotated word address.

*Order key.* An entry holds a key shift ``k`` (``fg_k``): ``log2 G'`` for a segment access, 0
for every other instruction. ``k`` is at most ``K_MAX = 2 + log2(EGS)`` (3 at Edge-DSP, 2 at
Sensor-Hub): NF >= 2 fields of EMUL <= 4 registers each, decoder rule 8. The key of a word a of
the entry's write range and of its ``ROLE_VS3`` range is ``a`` rotated right by k bits over W
bits::

  key(a) = (a >> k) | ((a & (2^k - 1)) << (W - k))        (key(a) = a for k = 0)

``lo`` is a multiple of ``G'`` (register alignment rule), so for ``a = lo + f * G' + j``,
``key(a) = j * 2^(W-k) + (lo >> k) + f``: the EG offset j in the high bits and the field group
in the low bits, increasing in (EG, field) order, and ``key(lo) = lo >> k`` is the smallest key
of the range. For k = 0 (one-field instructions, and segment accesses whose field group is one
word: fractional or unit EMUL at Sensor-Hub) the key is the word itself. The ``ROLE_VS2`` and
``ROLE_VS1`` ranges always use ``key(a) = a`` (of a segment access they can only hold the index
operand of an indexed segment access, out of order, not built).

The pointers of the write range and of the ``ROLE_VS3`` range count in keys: loaded with
``key(lo)``; a progress word w in the range sets the pointer to ``key(w) + 1``; a word a is
*pending* (not yet written, or not yet read) when ``lo <= a <= hi`` and ``key(a) >= ptr`` (see
"Hazard check"). For k = 0 this is the one-field rule (``ptr >= lo``, so the lower bound is
implied). Hence a consumer of field group f reading EG j proceeds in the cycle after the segment
load's write of EG j of field f was reported, for every f, exactly as on a one-field producer;
a younger writer of EG j of field group f waits (WAW) for the load's write of that word and
(WAR) for a segment store's read of it, not for the whole instruction. Words of a field group
f < nf above ``off(vl - 1)`` lie in the range but are never accessed (their key is above every
progress key): they stay pending until the instruction is done, as a conservative range. Every
progress of a segment access keeps the (EG, field) order, so its keys increase (asserted).

Range of an out-of-order read operand (``nonseq_vs2`` or ``nonseq_vs1``): the whole register
group, ``lo = reg * EGS``, ``hi = reg * EGS + G``, valid whenever the operand is read,
**also when the body is empty** (vl = 0 or vstart >= vl). An operand that is read outside the
body order, or outside ``[vstart, vl)`` (gathers, slide-down, reductions' vector operand,
vslideup's vs2 when vstart > 0, and vmv.x.s / vfmv.f.s, which read element 0 whatever vl is),
must be marked out of order by the decoder; otherwise a younger writer may overwrite the
words it has not yet read.

Flags: writes-v0 = write range valid and ``wr_lo < EGS`` (the range touches v0);
reads-v0 = ``dec.v0_rd`` and the body is not empty.

Empty body (vl = 0 or vstart >= vl): no in-order range is valid and reads-v0 is clear, so the
instruction creates no hazard for younger instructions and waits for nothing except through
out-of-order ranges; it still holds its entry until its completion token (a write progress
with ``last``) and its retirement.

Loading: at the end of cycle t+1 (the ``o_alloc`` cycle, see Issue) the entry takes its
ranges, flags and ``fg_k``, ``wr_ptr = key(wr_lo)``, ``rd_ptr[ROLE_VS3] = key(rd_lo[ROLE_VS3])``,
``rd_ptr[r] = rd_lo[r]`` for the other roles, done = 0.

Age. Entries are allocated at the tail and freed at the head of a circular buffer. Entry E is
*older* than entry I when both are allocated and E was allocated first; equivalently
``(E - head) mod SB_DEPTH < (I - head) mod SB_DEPTH``. The scheduler keeps this as a
registered matrix: when I is allocated, its row is the set of allocated entries not retiring
in that cycle; a retiring entry's column is cleared.

Progress
--------

All progress of cycle t is registered at the end of t and visible to hazard checks from
cycle t+1.

- Read progress ``i_rprog[q]`` (one per VRF requester, a granted read): for entry
  ``sb_id`` and role ``role``, when that role's range is valid, in order, and
  ``rd_lo <= word <= rd_hi``: ``rd_ptr = key(word) + 1`` (``word + 1`` for k = 0 and for the
  roles ``ROLE_VS2``, ``ROLE_VS1``). Otherwise (role not read, out-of-order
  role, word outside the range) the grant changes nothing. Reads of different roles of the
  same entry, and reads of different entries, are applied in the same cycle independently.
  The read pointer of an out-of-order role stays at ``rd_lo``.
- ``i_rprog_nosb[q]`` set: the grant reported on ``i_rprog[q]`` in the same cycle names no
  scoreboard entry; it changes nothing and is exempt from the progress assertions and from the
  read-rule assertion (both apply to every read progress with the flag clear). ``pip_top`` sets
  it for ``RQ_LSU_IX``: the LSU reads an indexed access's index register before or after the
  instruction's issue (its check walk before, once the index query reports the word written;
  its access walks later), with ``sb_id`` = ``o_sb_head`` at the request as its arbitration age
  only; the index role is out of order, so its progress would change nothing after issue
  either.
- Write progress ``i_wprog[c]`` (one per write channel): with ``we`` and
  ``wr_lo <= word <= wr_hi``: ``wr_ptr = key(word) + 1``. With ``last``: the entry is done (also
  without ``we``: a completion token).
- Retirement ``i_retire_valid``: the head entry (``i_retire_sb`` must equal ``o_sb_head``)
  is freed at the end of the cycle; ``o_sb_head`` advances and the entry is no longer
  allocated from the next cycle. The entry must be done, or receive its ``last`` write
  progress in the same cycle.

Requirements on the progress sources (checked by assertions): at most one write progress per
entry and cycle; at most one read progress per entry, role and cycle; progress only for
allocated, loaded, not yet done entries; in-order streams never go back
(``key(word) + 1 >= ptr``: a segment access's progress in (EG, field) order); every written
word lies in the write range.

Hazard check
------------

A request ``i_hz_req[p]`` in cycle t is answered by ``o_hz_ok[p]`` in cycle t, from the request
and the scoreboard state registered at the end of t-1 (so it includes every progress of cycle
t-1 and earlier, and excludes progress of cycle t). How the answer is formed depends on the
port (below, "Same-cycle and look-ahead ports"); the answer is the same. With ``valid`` low,
``o_hz_ok`` is high. The request names its instruction I (``sb_id``), up to three read words
``rd_word[r]`` (``rd_valid[r]``, indexed by role) and one write word (``wr_valid``,
``wr_word``). ``o_hz_ok`` is high unless, for some entry E older than I, one of the following
holds (E "live" means allocated and not done; a word a is *pending* in a range of E with
bounds lo, hi and pointer ptr when ``lo <= a <= hi`` and ``key_E(a) >= ptr``, with ``key_E``
the order key of that range, "Scoreboard entry", segment accesses: ``key_E(a) = a`` for every range of an
entry with k = 0 and for the ``ROLE_VS2`` and ``ROLE_VS1`` ranges):

=========== ========================================================================= ========
rule        E blocks the micro-op when                                                event
=========== ========================================================================= ========
RAW         some ``rd_valid[r]``, E's write range valid, E live,                      raw
            ``rd_word[r]`` pending in E's write range
WAW         ``wr_valid``, E's write range valid, E live,                              war_waw
            ``wr_word`` pending in E's write range
WAR         ``wr_valid``, for some role s E's range s valid, E live,                  war_waw
            ``wr_word`` pending in E's range s (``rd_ptr = rd_lo`` for an
            out-of-order role: any word of its range blocks until E is done)
v0 read     I reads v0 (its reads-v0 flag), E writes v0, E live                       raw
v0 write    ``wr_valid``, ``wr_word < EGS`` (a word of v0), E reads v0, E live        war_waw
=========== ========================================================================= ========

Notes for a reference model:

- Only older entries are checked; I itself and younger entries never block I.
- For k = 0, ``wr_ptr >= wr_lo``, so "pending" is ``wr_ptr <= a <= wr_hi``: "a in E's write
  range and not yet written". E's writes are in increasing word order, so a consumer reading
  word j proceeds in the cycle after the producer's write of j was reported (write at t,
  ``o_hz_ok`` at t+1, RAM read at t+2 at the earliest).
- For a segment access (k > 0) "pending" is "a in the range, and no word at or after a in
  (EG, field) order has been reported": a model may keep the last reported word ``w`` of the
  range and test ``lo <= a <= hi`` and not (``j(a) < j(w)``, or ``j(a) == j(w)`` and ``a <=
  w``), with ``j(x) = x mod G'``; before the first report every word of the range is pending.
  A consumer of EG j of any field group proceeds in the cycle after the write of that word was
  reported, as in the one-field case.
- The v0 read rule applies to every request of an instruction with reads-v0, whatever its
  ``rd_valid``/``wr_valid``.
- A request from an entry that is not allocated is a design error (assertion).

The check is a comparison of each request word with the registered bounds and pointer of each
range of each older entry (8 entries x (3 reads x 1 range + 1 write x 4 ranges)), an AND with
the registered age row of I, and an OR over the entries. For the write and ``ROLE_VS3`` ranges
the word is first rotated by the entry's key shift: the K_MAX + 1 rotations of a request word
are wiring, shared by the entries, and each entry selects one with its one-hot ``fg_k`` (an
AND-OR of K_MAX + 1 inputs per bit) ahead of the pointer compare, which runs in parallel with
the compares against lo and hi: about two gate levels more than one W-bit compare, plus a
32-input AND-OR tree.

Same-cycle and look-ahead ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

*Same-cycle port* (``HZ_AHEAD[p]`` = 0): ``o_hz_ok[p]`` is combinational from ``i_hz_req[p]``
and the registered state. The path runs from the requester's hazard-stage register through
the compares into the requester's launch logic: a port-to-port path of the unit.

*Look-ahead port* (``HZ_AHEAD[p]`` = 1): in cycle c the requester presents on ``i_hz_nxt[p]``
the request its hazard stage holds in cycle c+1 (the input of its hazard-stage register: the
next micro-op when the current one launches in c or the stage is empty, else the current
one; ``valid`` low when the stage will be empty). The scheduler checks that request in cycle c
against the state its registers take at the end of c, and registers the result; in cycle c+1
``o_hz_ok[p]`` and the port's wait flags are flop outputs. The state of the end of c is formed
from the registered state and the events of c:

- live flags (write range, read ranges, v0 read, v0 write): cleared by a ``last`` write
  progress or a retirement of the entry in c, as registered at the end of c;
- pointers: an entry whose write (or role's read) pointer advances in c to ``key(word) + 1``
  blocks a request word a when ``key(a) > key(word)`` (instead of ``key(a) >= ptr``), with the
  same bounds ``lo`` and ``hi``; the two compares run in parallel and the advance selects. The
  scoreboard gives each entry's progress key ``key(word)`` (the entry's rotation applied after
  the progress decode);
- the requester's own reads-v0 flag: the value loaded at the end of c when its entry is loaded
  in c;
- the age row of I: the registered row. An entry that retires in c is still in it, but its
  live flags are already clear. An entry loaded in c was allocated in c-1, after every
  instruction that can present a look-ahead request in c (the earliest hazard-stage cycle is
  t+2 for an instruction taken from the IB in cycle t, so its first look-ahead request is in
  t+1), so it is never older than the requester and its load needs no look-ahead.

The answer in c+1 is therefore the same, cycle for cycle, as the same-cycle answer to
``i_hz_req[p]`` in c+1: a consumer's micro-op for EG j still proceeds in the cycle after the
producer's write of j was reported, and chaining keeps its two cycles from write to read
request. ``i_hz_req[p]`` of a look-ahead port is used by the assertions only. The paths are: the
requester's look-ahead logic (its stepping registers, and its launch, which depends on
``o_hz_ok`` of c from a flop) into ``i_hz_nxt`` (an input-to-register path of the unit), and
the progress inputs ``i_wprog``/``i_rprog`` and the retirement through the entry decode and the
compares into the answer register (input to register).

Requirements on a look-ahead requester (checked by assertions): the request in the hazard
stage in c+1 equals the look-ahead request of c (also when it is not valid); a valid
look-ahead request names an allocated entry. The answer register is reset to "no request"
(ok high, no wait flag).

Index query
~~~~~~~~~~~

``pip_sched_ixq`` answers the LSU's question for the index reads of an indexed access's check
walk (LSU specification, "Index reader"): is index word w still to be written by an instruction
in the scoreboard? The asking instruction I has no entry: it is not issued, so every allocated
entry is older than I and there is no age row. The LSU asks only once every instruction older
than I has left the IB (two consecutive cycles), so every older writer is allocated and loaded
by then, and nothing younger is issued before I; a word found not pending therefore stays so
while I asks.

Rule: ``i_ixq_valid`` and ``i_ixq_word`` = w in cycle c; ``o_ixq_wait`` in c+1 (a flop) is high when
some entry E is live with a valid write range (``wr_live`` as registered at the end of c: a
``last`` write progress or a retirement of c clears it) and w is pending in E's write range at the
end of c: ``lo <= w <= hi`` and ``key_E(w) >= wr_ptr``, or, when E's write pointer advances in c,
``key_E(w) > key_E(word)`` of that progress (the look-ahead form of "Same-cycle and look-ahead
ports", the same next-state inputs as a look-ahead port). It is also high when an entry with a
valid write range is loaded in c (its bounds are not yet registered); with the LSU's IB condition
that is never an older writer, so it only costs a cycle. Low after reset and while no query was
made. Only RAW applies: an index read writes nothing and the index group of I is I's own read
range; the v0 rules do not apply (a writer of v0 holds it in its write range like any other
destination).

So a query of w in the cycle of the writer's write progress of w sees it written, and the LSU
loads the read request in c+1 and shows it in c+2: an index read request two cycles after the
write, as a consumer on a look-ahead port. The path runs from the LSU's query registers and the
progress inputs through the entry compares into the answer flop (input to register), and from
the flop to the LSU's request-load logic (register to output); no port-to-port path is added.
Cost: per entry one W-bit key select and three W-bit compares, an OR over the entries and a flop.

Status and stall events
-----------------------

``o_sb_head`` and ``o_sb_empty`` are registered. ``o_stall`` is registered: in cycle t+1 it
reports the events of cycle t. Issue-side events are exclusive; in a cycle without an IB
handshake exactly one is set, by priority:

1. ``unit_busy``: the issue buffer is full (its oldest instruction waits for its unit);
2. ``sb_full``: else, no scoreboard entry is free;
3. ``not_committed``: else, ``i_ib_wait`` (oldest IB entry present, not committed or resolved);
4. ``ib_empty``: else (``i_iss_valid`` and ``i_ib_wait`` low).

``raw_wait`` is set when some hazard port has a valid request refused with at least one RAW or
v0-read blocker (on a look-ahead port: its registered wait flags of the cycle); ``war_waw_wait`` when some port has a valid request refused with at least one
WAW, WAR or v0-write blocker. Both can be set in the same cycle.

Reset, flush, corner cases
--------------------------

- Reset empties the scoreboard (head = tail = 0), the issue buffer and the stall register.
  Nothing relies on initial values.
- No flush input: killed instructions never leave the IB.
- vl = 0 or vstart >= vl: see "Empty body"; the instruction is issued and takes an entry.
- Fractional LMUL: an operand of fractional EMUL lies in EG ``0 .. off(vl-1)`` of its
  register; its group size is one register.
- Mask-layout operands (compare destinations, mask sources, vlm/vsm with EEW 8 use element
  layout with evl): bit index ``>> log2(DLEN)``.
- Eight instructions allocated: the IB waits (``sb_full``); the issue buffer may still hold
  up to two allocated instructions waiting for their units.

Assertions
----------

Concurrent assertions (compiled unless ``SYNTHESIS``): ``o_unit_valid`` one-hot or zero;
issue payload stable while not accepted; legal unit number; no allocation when full or into
an allocated entry; retirement only of the allocated, done head; progress and hazard requests
only for allocated entries; one-hot progress selection per entry (and role); ``fg_k`` one-hot
and at most K_MAX, and 0 unless the write or ``ROLE_VS3`` range is that of a segment access;
ranges ordered and pointers within ``[key(lo), key(hi) + 1]`` for k = 0, and for k > 0 either
``key(lo)`` or one above the key of a word of the range; age matrix irreflexive, antisymmetric
and only over allocated entries; and the rules themselves at the VRF: a granted read of word a
never has a live older writer with a pending in its write range, a write of word w never has a
live older
writer or in-order reader that has not passed w, nor a live older out-of-order reader of w,
and the v0 rules hold at every progress event; the index query's registered answer equals its
rule applied to the last cycle's word and the registered state (unless an entry was loaded in
the last cycle); on each look-ahead port, the request equals
last cycle's look-ahead request, and the registered answer equals the same-cycle rule applied
to ``i_hz_req`` and the registered state (so every top-level test compares the two forms in
every cycle).

Timing estimate
---------------

The figures of this section were measured on the RTL before the order keys of segment
accesses and before PERM became a look-ahead port (both are in this specification). The index
query (``pip_sched_ixq``) is in none of them; it has not been synthesized. No
synthesis of the present RTL has been run: the key select adds about two gate levels ahead of
the pointer compares of every port (on the look-ahead ports in parallel with the progress
decode, on the two same-cycle LSU ports on their port-to-port path), and PERM's port-to-port
path is replaced by an input-to-register path like the arithmetic ports'.

Sensor-Hub, the RTL with the look-ahead ports (``flock /tmp/pip-synth.lock make synth
CONFIG=sensor_hub SYN_TOP=pip_sched``, :doc:`syn`: slang front end, the flow's ABC mapping at
the slow corner, OpenSTA at 2,000 ps with 800 ps of the period outside each port), unplaced
netlist: 20,162 cells (16,878 before), 1,384 flops. Each look-ahead port has 2,095 cells and
its two answer flops, each same-cycle port about 1,500 cells. Worst setup slack at the slow
corner by class: register to register +1,059 ps (``u_sb.wr_lo_r`` into a look-ahead answer
register), input to register +127 ps (``i_wprog`` through the entry decode, the advance select
and the compares into a look-ahead answer register), register to output +543 ps, input to
output -145 ps: the three same-cycle ports (PERM, LSU load, LSU store: ``i_hz_req`` to
``o_hz_ok``, -145, -145 and -96 ps; TNS -386 ps). Fast corner: +115 ps worst (the same
port-to-port paths), hold +2 ps before clock-tree synthesis. Before the change (every port
same-cycle) the worst was -221 ps on ``i_hz_req`` to ``o_hz_ok``, input to register +521 ps,
register to output +483 ps, register to register +1,290 ps, fast corner +64 ps. So the three
arithmetic ports meet the unit's port budgets; the unit as a whole does not until PERM and the
LSU present look-ahead requests (see "Not built").

Inside pip_top a look-ahead port's path runs from the answer flop through the sequencer's
launch into its look-ahead multiplexer and back into the compares and the answer flop; a
same-cycle port's path from the requester's hazard-stage register through the compares into
the requester's launch logic. An earlier measurement of the latter (Edge-DSP, every port
same-cycle; pip_sched, pip_vrf_ctrl and ``pip_seq #(0)`` connected as in pip_top in a
measurement wrapper outside the suite, ``VRF_RD_LAT`` = 3, 93,222 cells) gave +1,059 ps at
the slow corner from the sequencer's hazard-request register through the check and the launch
enable into its micro-op queue. Evaluating the rules ahead into registered tables per entry and
word (so that a check is a lookup) was tried before and does not shorten the same-cycle path
(41,006 cells, -374 ps as a unit). Not run: the look-ahead ports in such a wrapper, Edge-DSP,
placement, routing.

Not built
---------

Everything above is built. The ranges are only as precise as the decoder's operand fields;
the contract items on the decoder are: EMUL of whole-register accesses = number of registers,
the index operand in the vs2 fields, and the out-of-order flag on every source read outside
the body order.

Look-ahead requests from the LSU (not built in the LSU): its two hazard ports are same-cycle
ports, so ``pip_sched`` as a unit keeps two port-to-port paths (``i_hz_req[p]`` to
``o_hz_ok[p]`` for ``HZ_LSU_LD`` and ``HZ_LSU_ST``). Each of those requesters holds its
micro-op in registers (``pip_lsu_ld``: ``cand_r``; ``pip_lsu_st``: ``cand_sb_r`` and its word)
and can present their inputs on ``i_hz_nxt``; the port then joins ``HZ_AHEAD``, as PERM's did. Checking against the registered state instead of the next state
would shorten the scheduler's path but add one cycle to every chained consumer (three cycles
from write to read request); it is not used.
