pip_hif: host interface and instruction buffer
==============================================

``pip_hif`` holds the instruction buffer (IB): every instruction the host dispatched and the
VPU has not yet issued, with its decoded record and its speculation state. It feeds the
decoder and the LSU front end in order, reports resolutions to the host in order, applies
commit and flush, and hands committed, resolved instructions to the scheduler. The host-side
contract it implements is :doc:`../host-interface`; this document specifies the unit's ports
towards the rest of the VPU and its cycle timing.

Files (``rtl/hif/hif.f``, in compile order): ``rtl/hif/pip_hif_ctrl.sv`` (program-order
pointers, commit and flush checks and rewind), ``rtl/hif/pip_hif.sv`` (the unit: entries, feeds,
output registers).

Parameters and constants
------------------------

None of its own; everything comes from ``pip_pkg``: ``IB_DEPTH`` (N), ``IB_TAG_W``. Checked at
elaboration: N is a power of two and at least 2; ``SB_DEPTH <= IB_DEPTH`` (tags of instructions
in flight are unique, see :doc:`../host-interface`).

Ports
-----

Clock ``i_clk``, reset ``i_rst_n`` (synchronous, active low).

=================== ===== ============= =========================================================
port                dir   type          meaning
=================== ===== ============= =========================================================
*host dispatch*
i_disp_valid        in    logic         instruction offered
o_disp_ready        out   logic         accepted (registered)
i_disp              in    pip_disp_t    instruction and snapshot
o_disp_tag          out   pip_tag_t     tag of the next dispatch (registered)
*host resolution*
o_resol_valid       out   logic         one resolution (registered)
o_resol             out   pip_resol_t   tag, kind, cause, tval, elem (registered)
*host commit/flush*
i_commit_valid      in    logic         commit the oldest uncommitted entry
i_flush_valid       in    logic         kill i_flush_tag and younger
i_flush_tag         in    pip_tag_t     oldest tag to kill
*host status*
i_quiesce_req       in    logic         stop dispatch, drain
o_quiesce_ack       out   logic         drained (registered)
o_mem_idle          out   logic         no memory instruction in flight (registered)
*decoder*
o_dec_valid         out   logic         an entry is sent to pip_dec
o_dec_tag           out   pip_tag_t     its tag
o_dec_disp          out   pip_disp_t    its dispatch record
i_decd_valid        in    logic         a decoded record returns
i_decd_tag          in    pip_tag_t     its tag
i_decd              in    pip_dec_t     the record
*LSU front end*
o_mfe_valid         out   logic         a decoded legal memory entry is offered (registered)
o_mfe_tag           out   pip_tag_t     its tag
o_mfe_ent           out   pip_ibent_t   dispatch and decoded record
i_mfe_ready         in    logic         the LSU front end takes it
i_mres_valid        in    logic         the LSU resolves a memory entry
i_mres              in    pip_resol_t   its resolution (tag inside)
*broadcasts*
o_commit_valid      out   logic         an entry was committed in the previous cycle (registered)
o_commit_tag        out   pip_tag_t     its tag
o_kill_valid        out   logic         a flush was applied in the previous cycle (registered)
o_kill_tag          out   pip_tag_t     that tag and every younger one are dead
*issue*
o_iss_valid         out   logic         oldest entry, committed and resolved (registered)
o_iss_tag           out   pip_tag_t     its tag
o_iss_ent           out   pip_ibent_t   dispatch and decoded record
o_iss_vl            out   pip_vl_t      effective vl (see Issue)
o_iss_partial       out   logic         trapped memory instruction: elements [vstart, vl)
i_iss_ready         in    logic         the scheduler takes it; the entry is freed
o_ib_wait           out   logic         entries present, none ready to issue (stall counters)
*status inputs*
i_vrf_init_done     in    logic         the VRF initialization has finished
i_sb_empty          in    logic         no instruction executes (scoreboard empty)
i_lsu_idle          in    logic         the LSU has nothing outstanding (see below)
=================== ===== ============= =========================================================

Entry state
-----------

Each of the N entries holds: ``valid``; the wrap bit of its tag (the tag is ``{wrap, index}``);
``mem`` (major opcode LOAD-FP or STORE-FP, from the dispatch bits); the ``pip_disp_t``;
``decoded`` with the ``pip_dec_t``; ``at_lsu`` (accepted by the LSU front end); ``resolved``
with its resolution (kind, cause, tval, elem). Whether an entry is committed follows from the
commit pointer.

Seven tag-wide pointers walk the entries in program order (``dist(p)`` = ``p - free`` modulo
2N, so that the oldest entry has distance 0):

=========== ====================================================================
pointer     meaning
=========== ====================================================================
free        oldest allocated entry (freed at the issue handshake)
iss         next entry to load into the issue register (``free + o_iss_valid``)
commit      next entry to commit
resol       next resolution to load into the resolution register
mfe         next entry the LSU front-end walk looks at
dec         next entry to send to the decoder
tail        next tag to allocate (``o_disp_tag``)
=========== ====================================================================

Invariant: dist(iss) <= dist(commit) <= dist(resol) <= dist(mfe) <= dist(dec) <= dist(tail)
<= N, and the occupancy is dist(tail).

Dispatch
--------

``o_disp_ready`` is a flop: in cycle t+1 it is high when, after the updates of cycle t, the
occupancy is below N, and in cycle t ``i_vrf_init_done`` was high and ``i_quiesce_req`` low. It
is low during reset and in the cycle after. A handshake in cycle t writes entry ``tail`` (valid,
wrap, mem, disp; decoded, at_lsu and resolved cleared) and advances ``tail``; the entry is
visible from cycle t+1. A dispatch in a cycle with an applied flush is discarded (it is younger
than the flushed tag).

Decode feed
-----------

In every cycle where ``dec != tail`` the entry at ``dec`` is sent (``o_dec_valid``; tag and
disp from flops) and ``dec`` advances; one entry per cycle, no back-pressure. An entry
dispatched in cycle t is sent in cycle t+1. The decoder returns the record two cycles later
(``i_decd_valid`` in cycle t+3).

**The decode feed reads no entry.** Let L = dist(tail) - dist(dec). A cycle with L >= 1 sends
an entry, so L' = L - 1 + alloc <= L; a cycle with L = 0 gives L' = alloc <= 1; a flush sets
``tail`` = F and moves ``dec`` back to F when it is younger, so L' <= L. Hence L <= 1 in every
cycle, and L = 1 in cycle t+1 exactly when cycle t allocated: the entry at ``dec`` is always
the one dispatched in the previous cycle. ``o_dec_disp`` is therefore a register loaded with
``i_disp`` at every dispatch handshake (no read multiplexer over the entries); an assertion
checks L <= 1. A returning record takes the instruction bits and vstart of its trap
resolution from a two-stage delay line of the sent record: the decoder takes two cycles, drops
the records of killed entries but delays none, and the record of a killed and re-dispatched
tag is dropped here (see below), so a taken record is always the one sent two cycles earlier
(asserted).

A returning record is written when its entry is valid, has the same wrap bit, was sent (it is
older than ``dec``) and is not yet decoded; otherwise it is dropped. This drops every record of
a killed entry, including one returning in the flush cycle or the cycle after, before the tag is
given to a new instruction; a re-dispatched instruction with the same tag is sent again after
the flush, so a stale record cannot be taken for it. On write, ``decoded`` is set. If the record
is not a legal memory instruction (``legal = 0`` or ``unit != UNIT_LSU``) the entry is also
resolved: ``RESOL_OK`` when legal, else ``RESOL_TRAP`` with cause 2, tval = the instruction bits
zero-extended, elem = its vstart.

LSU front-end feed and memory resolution
----------------------------------------

The ``mfe`` walk looks at the entry at ``mfe`` when it is valid and decoded; a record returning
from the decoder in the same cycle for that entry counts as decoded (bypass). An entry that is
not a legal memory instruction is skipped (``mfe`` advances, one entry per cycle). A legal
memory entry is loaded into the ``o_mfe_*`` output register when that register is empty or is
taken in the same cycle, and ``mfe`` advances. ``o_mfe_valid`` stays high with the same content
until ``i_mfe_ready``, or until a flush kills the entry (the register is cleared at the end of
the flush cycle; an entry taken in the flush cycle is killed by the LSU when it sees
``o_kill_valid`` in the next cycle). At the handshake the entry's ``at_lsu`` is set.

Timing without contention: dispatch in cycle t, decoder record in t+3, ``o_mfe_valid`` in t+4.

``i_mres_valid`` resolves the entry named by ``i_mres.tag`` when it is valid with the same wrap
bit, ``at_lsu`` and not resolved; otherwise it is dropped (a resolution of an entry killed in
the same or the previous cycle). From the second cycle after ``o_kill_valid`` the LSU reports no
resolution for a killed entry. The LSU may resolve accepted entries in any order.

Resolution to the host
----------------------

The resolution register is loaded in every cycle in which the entry at ``resol`` is valid and
resolved, or is resolved in this cycle by a decoder record or by ``i_mres`` (bypass), and is
not killed by a flush of this cycle; ``resol`` then advances. So a resolution is on
``o_resol_*`` in the cycle after it arrives when all older resolutions have been shown before,
one per cycle. Non-memory instruction dispatched in cycle t: ``o_resol_valid`` in t+4. Memory
instruction resolved by ``i_mres`` in cycle m: ``o_resol_valid`` in m+1 at the earliest.

Commit
------

``i_commit_valid`` in cycle t is applied when ``commit != resol`` (the oldest uncommitted entry's
resolution has been loaded into the resolution register, so it is shown in cycle t or was shown
before) and that entry is not an illegal-instruction trap (decoded with ``legal = 0``); then
``commit`` advances. Otherwise the commit is ignored and an assertion fires. In cycle t+1
``o_commit_valid`` = 1 and ``o_commit_tag`` = the committed tag.

Flush
-----

``i_flush_valid`` with tag F in cycle t is applied when dist(F) <= dist(tail); a flush past the
tail is ignored. The host names an uncommitted tag: dist(commit') <= dist(F), where commit' is the
commit pointer after this cycle's commit. That condition is checked by an assertion only and is
not part of the decision, so ``i_commit_valid`` does not reach the flush, kill and rewind logic
(the host commit input reaches the commit pointer, the broadcast register and the issue
register's bypass, nothing else); a flush that breaks the host rule is applied as given. At the
end of cycle t:

- every valid entry with dist(entry) >= dist(F) becomes invalid;
- ``tail`` = F; each of ``dec``, ``mfe``, ``resol`` that is younger than F becomes F;
- the ``o_mfe_*`` register and the resolution register load nothing killed, and the
  ``o_mfe_*`` register is cleared if it holds a killed entry;
- a dispatch of cycle t is discarded.

In cycle t+1 ``o_kill_valid`` = 1, ``o_kill_tag`` = F, ``o_disp_tag`` = F, and the IB
presents nothing killed on any port. Receivers of ``o_kill_*`` kill every entry they hold whose
tag ``x`` satisfies ``(x - F) mod 2N < N`` (F and younger). In cycle t+1 they receive nothing
killed from the IB.

Issue
-----

The issue register holds the oldest allocated entry when it is committed. It is loaded when it
is empty or taken in this cycle (``i_iss_ready``), and the entry at ``iss`` is committed or is
committed in this cycle (commit bypass). ``o_iss_ent`` carries the dispatch and decoded
records, and

- ``RESOL_OK``: ``o_iss_vl`` = ``dec.evl``, ``o_iss_partial`` = 0;
- ``RESOL_TRAP`` (a memory instruction committed as partial): ``o_iss_vl`` = elem (k),
  ``o_iss_partial`` = 1;
- ``RESOL_TRIM``: ``o_iss_vl`` = elem (the trimmed vl), ``o_iss_partial`` = 0.

The issue handshake (``o_iss_valid && i_iss_ready``) frees the entry (``free`` advances). The
entry counts towards the occupancy until then. Commit in cycle c: ``o_iss_valid`` in c+1 when
the register is free. With ``i_iss_ready`` high the IB issues one instruction per cycle.
``o_iss_*`` is stable while ``o_iss_valid`` is high and ``i_iss_ready`` is low; committed entries
are never killed.

``o_ib_wait`` = the IB holds an entry and the issue register is empty (the oldest entry waits for
commit or resolution). It is combinational from flops.

Quiesce, memory idle
--------------------

``o_quiesce_ack`` (flop) is high in cycle t+1 when in cycle t ``i_quiesce_req`` was high, the IB
was empty, ``i_sb_empty`` and ``i_lsu_idle`` were high.

``o_mem_idle`` (flop) is high in cycle t+1 when in cycle t no valid entry had ``mem`` set, no
memory instruction was dispatched and ``i_lsu_idle`` was high. Requirement on the LSU:
``i_lsu_idle`` is low from the cycle after the LSU accepts an ``o_mfe`` entry or an issue until it
has no entry, no translation request, no AXI transaction (including reads of killed entries)
and no outstanding write response.

Entry storage
-------------

What each entry field is read by, with the outputs as specified above (N entries; a read
point is a multiplexer over the N entries):

=========================== ================================ ===============================
field                       written by                       read at
=========================== ================================ ===============================
``disp`` (every field)      dispatch (``tail``)              ``o_mfe_*`` load (``mfe``),
                                                             ``o_iss_*`` load (``iss``)
decoded record              decoder record (its tag)         ``mfe`` walk (legal, unit, and
                                                             the register), ``iss`` load
kind, elem                  decoder record or ``i_mres``     resolution (``resol``), ``iss``
cause, tval                 decoder record or ``i_mres``     resolution (``resol``)
valid, wrap, mem, decoded,  control (reset)                  every cycle (kill, checks,
ill, at_lsu, resolved                                        walks, memory idle)
=========================== ================================ ===============================

The decode feed reads no entry (see "Decode feed"): ``o_dec_disp`` is the dispatch register,
and the instruction bits and vstart of a decoder trap come from the delay line. Every other
payload field is read at two points, except cause and tval, which are read at one but written
by two sources in one cycle (a decoder trap and an LSU resolution of different entries). A
two-port RAM wrapper (one read, one write port) therefore holds none of them: a field read at
two points would be stored twice, and the second copy costs more than the second read
multiplexer. The payload stays in flops with one multiplexer per read point; the control
fields are flops by nature. ``disp`` is 256 bits at Sensor-Hub and 260 at Edge-DSP, the
decoded record 78.

Against the RAM wrapper's flop/macro rule (the common-cells specification, "Flop or macro"),
two copies of ``disp`` (one per read point) in fakeregfile_32x46 take six macros each. At
Sensor-Hub (8 x 256 = 2,048 bits per copy) the twelve macros' footprint, 2,516 um^2, is above
the flops' 1,577 um^2 and their second read multiplexer, so flops stay. At Edge-DSP (16 x 260
= 4,160 bits per copy, 47 % fill) the same 2,516 um^2 is below the flops' 3,203 um^2 and a
16-entry second read multiplexer: two macro copies would pay there. A RAM copy is read a cycle
before its value is needed (the wrapper's registered read data), so each read point must know
its next entry one cycle ahead; with the ports below, that is the next step for Edge-DSP.

Not built (it needs the port types of ``pip_pkg`` shared with the decoder, the LSU and the
scheduler, and the unit bench, which compares the full records): ports that carry only the
fields their consumer reads. The decoder reads insn, vtype, vl, vstart and frm; the LSU front
end opa, opb, priv, vstart and ten decoded fields; the scheduler pc, opa, opb, vstart, vtype,
vxrm, frm and the decoded record. Then insn and vl need no entry storage at all (the dispatch
register), pc and vxrm are read at issue only and priv at the LSU feed only (RAM bodies read
at one point), and the ``o_mfe_*`` register shrinks from 334 to 168 bits (Sensor-Hub).

Reset
-----

All control state is reset: pointers 0, every entry invalid, output registers empty,
``o_disp_ready`` 0. Entry payloads (disp, decoded record, resolution) are datapath flops without
reset, written before they are read.

Corner cases
------------

- vl = 0, vstart >= vl: no special handling; the entry issues with ``o_iss_vl`` = evl (0 or
  below vstart) and the units produce a completion token only.
- Memory trap with k = vstart: issued with ``o_iss_vl`` = vstart, ``o_iss_partial`` = 1.
- A flush of F = tail kills nothing (except a dispatch of the same cycle) and still broadcasts
  ``o_kill_*``.
- Commit and flush in the same cycle: the commit is applied first; the flush must then name
  an uncommitted entry.
- IB full: ``o_disp_ready`` is low in the cycle after the dispatch that filled it; a free at
  cycle t gives ``o_disp_ready`` in t+1.

Assertions
----------

Commit without a shown resolution, commit of an illegal-instruction trap, flush of a tag outside
the uncommitted range; decoder record for a valid, sent entry that is already decoded;
``i_mres`` for a valid entry that is not at the LSU or already resolved; ``o_mfe_*`` and
``o_iss_*`` stable until taken (``o_mfe_*`` unless killed); occupancy at most N; pointer order
invariant; ``o_iss_tag`` equals ``free`` while valid; an entry loaded for issue is resolved and
not illegal; no dispatch into a full IB; control inputs never X after reset.

Status
------

Run on this RTL (decode feed from the dispatch register, delay line): ``make lint``, ``make
elab`` at both configurations, the unit bench ``dv/tests/hif`` (6 tests at each configuration,
with the RTL decoder and the model decoder) and the top-level bench ``dv/tests/top_vpu`` at
Sensor-Hub (directed, rand_s1, rand_s2, rand_mem, flush_random, reset_traffic,
rand_cluster_mix, quiesce_disp) and at Edge-DSP (the same and five benchmarks) pass. A planted
fault in a copy of the tree (the trap's instruction bits taken one stage early) failed
``hif/rtl_s1`` with 492 mismatches. ``make synth SYN_TOP=pip_hif`` was not run on this RTL
(see :doc:`syn`, "Sequencer and host interface storage", for a generic-gate estimate).
