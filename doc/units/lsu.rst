Vector load-store unit (pip_lsu)
================================

``pip_lsu`` executes every vector memory instruction. Its front end walks memory instructions
in program order ahead of commit: it computes each instruction's byte span, checks element
alignment, translates the pages through the host MMU, resolves the instruction (OK, a precise
trap, or a trimmed vl) and, for idempotent pages of loads, issues AXI4 reads before commit
(run-ahead) into the read table and the read data buffer. Its back end executes committed
instructions issued by the scheduler: loads drain the read data buffer in order through the load
aligner into the LSU result queue of the writeback; stores read their data from the VRF, align it
and write it through AW/W, and complete when all write responses are back. Loads and stores have
separate back-end paths and run concurrently. The LSU also answers the scalar memory ordering
handshake.

This release step executes unit-stride (``vle8/16/32/64.v``, ``vse8/16/32/64.v``), fault-only-first
(``vle8/16/32/64ff.v``), mask (``vlm.v``, ``vsm.v``), whole-register (``vl<n>re<eew>.v``,
``vs<n>r.v``), strided (``vlse8/16/32/64.v``, ``vsse8/16/32/64.v``) and indexed
(``vluxei8/16/32/64.v``, ``vloxei8/16/32/64.v``, ``vsuxei8/16/32/64.v``, ``vsoxei8/16/32/64.v``:
any index EEW with any data EEW) and segment (``vlseg<nf>e<eew>.v``,
``vsseg<nf>e<eew>.v``, ``vlseg<nf>e<eew>ff.v``, strided ``vlsseg``/``vssseg`` and indexed
``vluxseg``/``vloxseg``/``vsuxseg``/``vsoxseg``, NF = 2 to 8) accesses, masked and unmasked, with
any vstart and both policies. The structure is the final one; see "Not built yet".

Unit-stride, fault-only-first, mask, whole-register and unit-stride segment accesses are *span
accesses*: their bytes
form one contiguous span of at most two pages, moved in full-width bursts. Strided and indexed
accesses (strided and indexed segments included, whose element is a segment) are *element
accesses*, checked and translated element by element (sections "Element
address generator" to "Store back end"). A strided access of the *dense* stride class (a positive
power-of-two stride from EEW to DB bytes) moves the elements of one aligned 16-beat block of an
idempotent page in one INCR burst of the beats they occupy, every element of a beat in that beat;
every other element is its own narrow single-beat AXI transfer.
Indexed accesses take their element addresses from the index register, read by the index reader
(section "Index reader").

Source files (``rtl/lsu/lsu.f``, compile order):

================== =========================================================================
module             function
================== =========================================================================
pip_lsu_seg_pkg    constant tables of the segment block layout, built at elaboration
                   (``rtl/pkg/pip_lsu_seg_pkg.sv``)
pip_lsu_pkg        LSU-internal constants and types (``rtl/pkg/pip_lsu_pkg.sv``)
pip_lsu_liq        LSU instruction queue (LIQ): per-instruction state, commit, kill, issue
                   matching, ordering matrix, outstanding-burst counters, retirement
pip_lsu_eag        element address generator: element addresses by accumulation, one-page
                   translation cache, translation requests (three instances)
pip_lsu_ixr        index reader: index register reads (RQ_LSU_IX), one index stream per
                   element walker (queue, extraction), readiness query of the check walk
pip_lsu_chk        check walk of element accesses before commit (resolution)
pip_lsu_pgb        first element (segment) on page 1 of a two-page span access, in three
                   registered steps (resolution)
pip_lsu_span       span step: start and end of the span, pages, beat-stream parameters
pip_lsu_fe         front end: accept, span step, resolution (with v0 scan)
pip_lsu_xlate      translation port: page walk of span accesses, arbitration of the element
                   walkers' requests, in-order response tracking
pip_lsu_ar         run-ahead read generator (AR channel): bursts and element reads
pip_lsu_rt         read table: one entry per ARID, R channel, read data buffer writes
pip_lsu_rdb        read data buffer: slot reservation, valid bits, RAM (pip_ram_1r1w)
pip_lsu_lerr       bus-error check of loads: first active errored element of an errored beat
pip_lsu_sdi        segment load deinterleaver: block buffers, field rotation and selection
pip_lsu_lsf        field stepper of strided and indexed segment loads in the load aligner
pip_lsu_lda        load beat stream and load aligner (span and element loads), block positions
pip_lsu_ld         load EG stepper and merge
pip_lsu_ldp        load path: pip_lsu_ar, pip_lsu_rt, pip_lsu_rdb, pip_lsu_lda, pip_lsu_ld
pip_lsu_sil        segment store interleaver: block buffers, field selection and rotation
pip_lsu_st         store back end: EG stepper, store data reads, span store aligner, W queue
pip_lsu_ste        element store path: store access walk, element splitter
pip_lsu_wr         store bursts and element writes: AW, W, write table, B channel
pip_lsu_stp        store path: pip_lsu_st, pip_lsu_ste, pip_lsu_wr
pip_lsu_ord        scalar ordering handshake and the tag table of memory instructions
pip_lsu_res        result port (credits, store completions before load tokens), bus-error event
pip_lsu_cpl        completion side: pip_lsu_res, pip_lsu_ord, idle
pip_lsu            top: the above
================== =========================================================================

Conventions
-----------

- Clock ``i_clk``; ``i_rst_n`` synchronous, active low. "Cycle t" is the clock period that ends
  with rising edge t; a register loaded at the end of t shows its value in t+1.
- ``DB`` = ``DLEN_BYTES`` (32 at Edge-DSP, 16 at Sensor-Hub). The LSU requires
  ``AXI_DATA_W == DLEN`` (checked at elaboration): one AXI beat is one element group (EG).
- ``EEW`` is the instruction's element width (``dec.eew_vd``, log2 bytes ``e``); ``evl`` is
  ``dec.evl`` (vl, or the evl of a mask or whole-register access); ``vs`` is vstart.
- Image byte b of a span access is the byte at virtual address ``base + b`` (``base`` =
  ``opa``); EG j of the register group holds image bytes ``[j*DB, (j+1)*DB)``. Element i of any
  access is register-group bytes ``[i << e, (i + 1) << e)``, in EG ``(i << e) >> log2 DB``.
- Element i of a strided access is at virtual address ``a(i) = base + i * stride`` (``stride`` =
  ``opb``, two's complement, any value including 0 and negative; all address arithmetic is
  modulo 2^64, as in the RISC-V "V" Vector Extension 1.0, section 7.5).
- Element i of an indexed access is at virtual address ``a(i) = base + zext(x(i))``: ``x(i)`` is
  element i of the index operand, bytes ``[i << ei, (i + 1) << ei)`` of the register group that
  starts at register ``vs2`` (``dec.vs2``), with ``ei`` = ``dec.eew_vs2`` (the width field: 8 to
  64 bits); the data EEW ``e`` is ``dec.eew_vd`` = SEW (RISC-V "V" Vector Extension 1.0, section
  7.6). The sum is modulo 2^64, so a 64-bit index is effectively signed.
- Ordered (``vloxei``, ``vsoxei``) and unordered (``vluxei``, ``vsuxei``) indexed accesses are
  executed alike, in element order: every walk takes elements in increasing index order, and
  element writes to one physical page keep that order on AXI (same AWID). The unordered forms
  thus get the ordered behaviour, which the specification allows.
- An element is *active* when ``vm = 1`` or its v0 bit is set, *misaligned* when its address is
  not a multiple of its size, and *faulting* when it is misaligned or its page translates with a
  page or access fault.
- ``LIQ_DEPTH`` = ``IB_DEPTH`` (16 / 8). Tags are compared by age as described in "Tags".

Ports
-----

Arrays are unpacked. Types are those of ``pip_pkg``.

===================== ===== ====================== =============================================
port                  dir   type                   meaning
===================== ===== ====================== =============================================
*Front end (from pip_hif)*
------------------------------------------------------------------------------------------------
i_mfe_valid           in    logic                  a decoded memory IB entry is offered, in order
i_mfe_tag             in    pip_tag_t              its tag
i_mfe_ent             in    pip_ibent_t            snapshot and decoded fields
o_mfe_ready           out   logic                  accepted (registered: LIQ not full)
o_mres_valid          out   logic                  one resolution (registered), in program order
o_mres                out   pip_resol_t            tag, kind, cause, tval, elem
i_commit_valid        in    logic                  an instruction was committed
i_commit_tag          in    pip_tag_t              its tag
i_kill_valid          in    logic                  kill i_kill_tag and every younger instruction
i_kill_tag            in    pip_tag_t              oldest killed tag
i_dmem_valid          in    logic                  *added*: the host's dispatch handshake of a
                                                   vector memory instruction (LOAD-FP/STORE-FP
                                                   with vector width, legal or not), same cycle
i_dmem_tag            in    pip_tag_t              *added*: its tag
i_dmem_store          in    logic                  *added*: it is a STORE-FP
i_disp_tag            in    pip_tag_t              *added*: pip_hif's ``o_disp_tag`` (next tag)
i_ib_wait             in    logic                  *added*: pip_hif's ``o_ib_wait``
i_sb_empty            in    logic                  *added*: pip_sched's ``o_sb_empty``
*Issue (from pip_sched)*
------------------------------------------------------------------------------------------------
i_iss_valid           in    logic                  a committed memory instruction is issued
o_iss_ready           out   logic                  accepted (registered queue state)
i_iss                 in    pip_iss_t              payload (sb_id, vl, vstart, vm, vma, vta, vd)
*Hazard checks*
------------------------------------------------------------------------------------------------
o_hz_req[2]           out   pip_hz_req_t           [0] load EG write (HZ_LSU_LD), [1] store data
                                                   read (HZ_LSU_ST); registered
i_hz_ok[2]            in    logic                  the request may proceed (same cycle)
o_ixq_valid           out   logic                  *added*: index query of the check walk's next
                                                   index word (registered; "Index reader")
o_ixq_word            out   pip_word_t             *added*: that word
i_ixq_wait            in    logic                  *added*: the word of the last cycle's query
                                                   is still to be written (pip_sched, flop)
*VRF reads*
------------------------------------------------------------------------------------------------
o_rreq[3]             out   pip_vrf_rreq_t         [0] store data (RQ_LSU_ST), [1] old
                                                   destination (RQ_LSU_LD), [2] index
                                                   (RQ_LSU_IX: role ROLE_VS2, sb_id =
                                                   ``i_sb_head`` at the request's load; see
                                                   "Index reader")
i_rgnt[3]             in    logic                  grant (same cycle)
i_rrsp[3]             in    pip_vrf_rrsp_t         data, VRF_RD_LAT cycles after the grant
i_v0                  in    logic [VLEN-1:0]       flop copy of v0
*Results (to pip_wb, source UNIT_LSU)*
------------------------------------------------------------------------------------------------
o_res                 out   pip_res_t              token (registered), no ready
i_res_credit          in    logic                  one credit returned
i_sb_head             in    pip_sbid_t             oldest scoreboard entry: v0 is final for a
                                                   masked element load of a device page and
                                                   for the bus-error check of a masked load
                                                   (age order comes from the LIQ); the sb_id
                                                   of index reads
*Translation port*
------------------------------------------------------------------------------------------------
o_xreq_valid          out   logic                  request (registered, held until ready)
i_xreq_ready          in    logic                  the MMU accepts
o_xreq_vpn            out   logic [VPN_W-1:0]      virtual page number
o_xreq_store          out   logic                  store access
o_xreq_priv           out   logic [1:0]            effective privilege
i_xrsp_valid          in    logic                  response, in request order, never stalled
i_xrsp_ppn            in    logic [PPN_W-1:0]      physical page number
i_xrsp_page_fault     in    logic                  page fault
i_xrsp_access_fault   in    logic                  access fault
i_xrsp_idempotent     in    logic                  0: device page
i_xrsp_cacheable      in    logic                  AxCACHE selection
*Ordering handshake*
------------------------------------------------------------------------------------------------
i_ord_valid           in    logic                  a scalar access asks to proceed
i_ord_store           in    logic                  1: store or AMO
i_ord_tag             in    pip_tag_t              youngest vector instruction before it
o_ord_ready           out   logic                  it may proceed
*AXI4 master*
------------------------------------------------------------------------------------------------
o_axi_aw*, i_axi_awready   AW: id, addr, len, size, burst, lock, cache, prot, qos
------------------------------------------------------------------------------------------------
o_axi_w*, i_axi_wready     W: data, strb, last
------------------------------------------------------------------------------------------------
i_axi_b*, o_axi_bready     B: id, resp (``o_axi_bready`` = 1; registered at the port)
------------------------------------------------------------------------------------------------
o_axi_ar*, i_axi_arready   AR: id, addr, len, size, burst, lock, cache, prot, qos
------------------------------------------------------------------------------------------------
i_axi_r*, o_axi_rready     R: id, data, resp, last (``o_axi_rready`` = 1; registered at the port)
------------------------------------------------------------------------------------------------
*Status and DFT*
------------------------------------------------------------------------------------------------
o_buserr              out   pip_buserr_t           bus-error event (registered)
o_idle                out   logic                  nothing in the LSU (registered)
i_scan_en             in    logic                  *added*: scan shift (RAM wrapper)
i_mbist_en            in    logic                  *added*: MBIST owns the read data buffer RAM
i_mbist_we            in    logic                  *added*: MBIST write
i_mbist_addr          in    logic [7:0]            *added*: MBIST row (slot)
i_mbist_wdata         in    logic [AXI_DATA_W-1:0] *added*: MBIST write data
o_mbist_rdata         out   logic [AXI_DATA_W-1:0] *added*: MBIST read data
===================== ===== ====================== =============================================

**AXI input registers.** R and B are never back-pressured, so every R beat (valid, id, data,
resp, last) and every B response (valid, id, resp) is registered at the port and handled in the
next cycle: the read table, the read data buffer write, the write table and everything behind
them see only these registers, so the AXI inputs reach a register through no logic. A beat
arriving in cycle t is written into the read data buffer at the end of t+1 (one cycle later than
a direct write), and a B response of cycle b is matched in b+1. The cycle lengthens the read
loop that the read data buffer covers by one (see "Queue and buffer sizes") and costs no
throughput.

AXI widths: ``o_axi_awid``/``o_axi_arid``/``i_axi_bid``/``i_axi_rid`` ``AXI_ID_W``;
addresses ``AXI_ADDR_W``; data ``AXI_DATA_W``; strobes ``AXI_STRB_W``.

Tags
----

Tags are IB tags (index plus wrap bit, ``2*IB_DEPTH`` values). The LSU keeps ``Cn``, the next tag
to commit: 0 after reset, ``i_commit_tag + 1`` after each commit. Every uncommitted in-flight
instruction has ``(tag - Cn) mod 2*IB_DEPTH < IB_DEPTH``.

- **Kill.** ``i_kill_valid`` with ``K`` kills every *uncommitted* instruction x with
  ``(x - K) mod 2N < N`` (``N`` = ``IB_DEPTH``): x is K or younger. Every uncommitted tag and K
  lie within N tags of each other (K is uncommitted or the next dispatch tag), so the sign bit
  of the tag difference decides, without ``Cn``. An instruction committed in the kill cycle is
  the oldest uncommitted one, older than K, so the registered committed bits suffice and the
  commit of the same cycle (``i_commit_*``) is not on the kill path (LIQ, tag table, the entry
  offered on ``i_mfe``). It applies to the LIQ, an entry offered on ``i_mfe`` in the same cycle, and the tag
  table as registered. pip_hif shows ``i_commit_*`` and ``i_kill_*`` one cycle after the host's
  commit and flush; ``i_dmem_*`` is the host's dispatch handshake itself (same cycle), so a
  dispatch in the host's flush cycle is in the table when the kill arrives and is killed, and a
  dispatch notified in the kill cycle (it followed the flush and may reuse tag K) is not.
- **Ordering age.** For the ordering handshake, x is *at or older than* T when
  ``(D - 1 - x) mod 2N >= (D - 1 - T) mod 2N`` with ``D`` = ``i_disp_tag``. All instructions the
  LSU tracks lie within ``IB_DEPTH + SB_DEPTH`` tags before D, and T within ``IB_DEPTH + 1``
  (host rule), so the comparison is exact.

LSU instruction queue (LIQ)
---------------------------

A circular buffer of ``LIQ_DEPTH`` entries, allocated in program order at the tail by the front
end (``i_mfe`` handshake) and freed in order at the head when the back end has finished the
instruction and it is memory done (a store completes before its write responses and stays until
its last one is counted). Killed entries (always a suffix of uncommitted entries) are removed
in the kill cycle: the tail moves back to the oldest killed entry. ``o_mfe_ready`` = LIQ not full
(registered). Each entry holds the snapshot fields (tag, base, vstart, evl, EEW, vm, store, mask
access, fault-only-first, element access, stride, indexed access, index register and EEW,
privilege), the span (below), both page
translations, the resolved vl, the scoreboard entry it was issued with, status bits (spanned,
translated, ordered, resolved, committed, issued, AR walk done, memory done, done, ordering
ended), a count of its outstanding AXI transfers, and one row of the ordering matrix. The count takes up to two
increments (AR, AW) and two decrements (last R beat, B response) per cycle; the counts plus and
minus one and two are formed from the register and the cycle's net change selects one, so the
AR issue of the cycle, which depends on the kill decision, passes one select.

An entry outlives its instruction's completion: a completed store stays until its last B
response is counted, and a completed load stays behind an older entry that is not freed yet
(entries are freed in order at the head). From its completion the host may dispatch the
instruction's tag again, so no state of an entry is applied by tag to the tag table of the
scalar ordering handshake after the entry's own ending event (section "Scalar ordering
handshake"). For a load, that event is *ordering end*: the first cycle in which the entry is
memory done or done (a load whose remaining pages are not accessed can complete before its AR
walk has passed it, so either may come first). ``o_ld_end`` marks the loads whose ordering end
is in this cycle: valid, a load, memory done or done, and its ordering-ended bit (cleared at
allocation) not yet set; the bit is set at the end of that cycle, so each load ends once.
``o_ld_end`` is one level of logic on the entry's registers. ``o_ord_open`` (assertions only)
marks the entries whose end is still to come: a valid load whose ordering-ended bit is clear,
or a valid store that is not done.

The snapshot of the entry offered on ``i_mfe`` is written into the free slot at the tail in every
cycle in which the LIQ is not full; the slot becomes an entry when the accept sets its valid bit.
So the enables of the snapshot registers are registered state: neither the accept handshake nor
the kill of the offered entry (a tag compare on ``i_kill_tag``) reaches them. The ordering row
of the entry at the resolution pointer reads that entry's span, pages and kind through a one-hot
select (``i_chk_sel``, a register of the front end) instead of the binary index, so no index bit
drives the selection of every field.

Pointers walk the LIQ in order: span, translation request, resolution, AR (loads only) and issue.
A pointer left on a killed entry moves to the new tail (the AR walk and the resolution step test
that from the kill vector: it is at or past the oldest killed entry when its own entry is killed or it is at the
tail, since killed entries are a suffix). The head entry is freed when its back
end is done, its walk has passed it (a load with no accessed page can finish before the
walk reaches it) and none of its transfers is outstanding (a completed store waiting for its
write responses).

Issue: ``o_iss_ready`` is high while the seven back-end queues (two load, four store and the
element-store queue, 4 entries each) all have room; it does not depend on ``i_iss_valid`` or the
payload. The issued instruction is the LIQ entry at the issue pointer (assertion: same tag,
committed).

Front end
---------

**Accept (cycle t).** The entry is written into the LIQ with ``ofs_s = vs << e`` and
``ofs_e = (evl << e) - 1`` and ``empty = (vs >= evl)``, the access kind (``fof``: a
fault-only-first load; ``elem``: a strided or indexed access, an element access; ``ix``: an
indexed access) and, for strided accesses, ``stride = opb``; for indexed accesses the index
register ``ix_reg = dec.vs2`` and the index EEW ``ix_eew = dec.eew_vs2``. The front end expects legal LSU entries of the built access types only
(assertion).

**Span (one instruction per cycle, in t+1).** Every entry is spanned in the cycle after its accept
(at most one accept per cycle), so the span step (``pip_lsu_span``) works on its own copy of the
accepted snapshot, loaded in every cycle with room in the LIQ, and reads nothing from the LIQ; a
kill does not gate it (the span of an entry killed in t+1 goes into its freed slot and is never
used). ``s = base + ofs_s``,
``e = base + ofs_e`` (two 64-bit adders). Stored: ``vpn0 = s >> 12``, ``s_lo = s[11:0]``,
``e_rel = {s[12] != e[12], e[11:0]}`` (offset of the last byte from page 0), ``two_pages``
(``e_rel[12]``), ``misal = base[e-1:0] != 0``, ``o = base mod DB``, and the load beat-stream
parameters (see "Load back end"). A span never exceeds 4 KiB (at most 8 registers of VLEN
bits), so an instruction touches at most two pages. For an element access only ``n_eg`` (EGs
of ``[vs, evl)``) is used; its address fields have no meaning and ``misal`` and ``two_pages``
are stored as 0.

**Translation of span accesses.** An entry that is not empty, not misaligned and not an element
access sends one request (page 0: ``vpn0``) or two (page 1: ``vpn0 + 1``), with ``store`` and
``priv``, from the *page walk* of ``pip_lsu_xlate``, in LIQ order. Element accesses are translated
by their element walkers (see "Element address generator"); the page walk passes them in one
cycle. A page is *ok* when translated with neither fault.

**Translation port.** ``pip_lsu_xlate`` owns the registered request port (held until
``i_xreq_ready``). Four requesters share it, in fixed priority: the store access walk
(``pip_lsu_ste``), the load access walk (``pip_lsu_ar``), the check walk (``pip_lsu_chk``), the
page walk. A requester's request is loaded into the request register when the register is free
or accepted in that cycle and fewer than ``XLATE_OUTSTANDING`` requests are loaded or accepted
without response (a counter; a request is not loaded when the count is at the limit), so at
most that many are outstanding. A tracker of ``XLATE_OUTSTANDING`` entries (requester, LIQ
index, page, killed) maps each in-order response to its requester: the page walk writes the
translation into the LIQ in the response cycle, an element walker fills its translation cache.
Responses of killed entries are dropped (a request of an entry killed while in the register or
the tracker is marked killed), and a walker's request is not taken in the cycle its entry is
killed. A walker's request is taken in the cycle after its miss; its response comes in a later
cycle than the take (the request register lies between them), and in request order. Each element
walker has at most one request outstanding, and a walker starts a new walk only once the
response of its last request has come or been dropped, so every response reaches the walk that
requested it.

**Resolution (in order, one per cycle).** When the entry at the resolution pointer is spanned
and translated (an element access: spanned), the LSU writes its ordering-matrix row and sets
*ordered* (this enables its AR walk), then decides the resolution. Element accesses take their
resolution from the check walk ("Check walk"). For span accesses it decides the fault range
``[flo, fhi)`` of element indices:

- empty: no range (OK);
- misaligned: ``[vs, evl)``, cause 4 (load) / 6 (store);
- page 0 faults: ``[vs, two_pages && page 1 ok ? ib : evl)``; page 0 ok and page 1 faults:
  ``[ib, evl)``, where ``ib = vs + ((4096 - s_lo) >> e)`` is the first element on page 1; cause
  13/15 for a page fault, 5/7 for an access fault (of the page holding the trap element).
  ``ib`` is formed by ``pip_lsu_pgb`` in three registered steps (``(4096 - s_lo) >> e``; the
  quotient of a segment access, see "Segment accesses"; the sums with vs) while the entry is
  ready at the resolution pointer, so an access that touches two pages and has a page fault waits
  there three cycles before its resolution step; every other access resolves in the cycle it is
  ready.

**Resolution datapath.** The entry at the resolution pointer is read through one-hot copies of its
index, not through the binary pointer: one selects the fields of the decision (kind, vm, vstart,
evl, EEW, nf, tag, span offsets, page status), a second one, held one position ahead so that
synthesis keeps the two apart, selects the wide fields that are only registered (base, stride,
first page). A kill in the resolution cycle never gates a wide register: the R1 register below
and the check walk's parameters are loaded regardless, and only the valid and state flops (R1
valid, the state, the pointer, the check walk's and index reader's start) take the kill. The
pointer moves back to the new tail when the entry before it is killed.

Unmasked (``vm = 1``): trap at ``k = flo``. Masked with a non-empty range: the trap element is
the first active element ``k`` in the range, which needs the final v0: the resolution waits
until every older instruction has retired (``Cn`` equals the entry's tag, ``i_ib_wait`` and
``i_sb_empty`` are high, in two consecutive cycles; the condition then holds until the entry is
resolved, because nothing younger can issue), then scans ``i_v0`` (range mask in one cycle,
trailing-zero count in the next). No active element in the range: OK.
``tval = base + (k << e)`` (one more cycle); the page boundary ``(vpn0 + 1) << 12`` of a segment
trapping on page 1 is formed in the same cycle, from the first page held in the R1 register.

**Fault-only-first (RISC-V "V" Vector Extension 1.0, section 7.7).** A ``vle<eew>ff.v`` whose
trap element k (found as above, misaligned included) is element 0 resolves as ``RESOL_TRAP``
exactly like ``vle<eew>.v``. With ``k > 0`` it resolves as ``RESOL_TRIM`` with ``elem = k`` (the
trimmed vl), ``cause = 0`` and ``tval = 0``, and no trap is taken: the host commits it with vl =
k, the issue payload carries ``vl = k`` and ``partial = 0``, and the instruction executes as a
load with vl = k (tail policy for the elements from k on in written EGs; beats fetched for
elements at or past k are drained). k is an element index, not relative to vstart: with
``vs > 0`` a fault at element vs trims vl to vs, and the instruction writes nothing. SLVERR and
DECERR never trim (they are not precise, see "Errors").

``o_mres`` is registered; the resolution of an unmasked span access is shown 3 cycles after its
last translation response (2 cycles after span for an instruction without translation) when no
older resolution is pending, 6 cycles after it for an access that touches two pages and has a
page fault (the ``pip_lsu_pgb`` steps); the resolution of an element access 3 cycles after the check walk
took its deciding element (the trap element, or the last element). A killed entry's resolution is
not shown after the kill cycle. The resolution also writes the *resolved vl* into the LIQ
(``k`` for a trap, ``evl`` otherwise), which the AR walk of element loads uses for device pages.

Element address generator
-------------------------

``pip_lsu_eag`` produces the addresses of one element access in element order and translates them
through a one-page translation cache. Three instances: the check walk (before commit), the load
access walk (in ``pip_lsu_ar``) and the store access walk (in ``pip_lsu_ste``). Each output is
either one element or, in dense mode, a *group* of consecutive elements.

- **Start** (walker idle): parameters base, stride, first element ``f``, end element ``n`` (the
  walk covers ``[f, n)``), EEW, store, privilege and the LIQ index. The translation cache is
  invalidated. With ``f = 0`` the first address is ``base`` in the next cycle. With ``f > 0``,
  ``f * stride`` is formed by Horner's scheme over the ``VL_W`` bits of f (one shift and one
  64-bit add per cycle, ``VL_W`` cycles: 10 at Edge-DSP, 8 at Sensor-Hub) and ``base`` is added in
  one more cycle; no multiplier is used. After that each address is the previous one plus
  ``stride`` (one 64-bit add per element), or plus ``c << ls`` after a group of c elements.
- **Dense stride class** (``dense_ls`` of ``pip_lsu_pkg``, decided at the start from stride, EEW
  and base, the same function in every walker and in the load aligner): a strided (not indexed)
  walk is *dense* when ``stride = 2^ls`` with ``e <= ls <= log2 DB`` (EEW to DB bytes, positive)
  and ``base`` is a multiple of EEW. Then no element is misaligned, every beat between the first
  and the last element of a walk holds at least one element, and the elements of a beat sit at
  the beat offsets ``(a mod DB) + m * stride``. Every other stride (0, negative, not a power of
  two, below EEW or above DB, or a misaligned base) and every indexed walk is *sparse*: one
  element per output, as below.
- **Groups** (dense walk, E0 hits and its page is ok and idempotent): E0 takes the elements
  ``[i, i + c)`` up to the end of the aligned 16-beat block (``BLK = 16 * DB`` bytes, a divisor
  of 4 KiB, so one page) of its address a: ``c = min(n - i, ((BLK - 1 - (a mod BLK)) >> ls) +
  1)``, which occupy the beats ``(a mod BLK) >> log2 DB`` to ``((a mod BLK) + ((c - 1) << ls)) >>
  log2 DB`` of the block (``blen`` = beats - 1, at most 15). The group is one output (E1: first
  element i, its addresses, ``cnt = c``, ``grp = 1``, ``blen``, ``last`` when ``i + c = n``) and E0
  moves to element ``i + c`` at address ``a + (c << ls)``. On a page that is not ok or not
  idempotent (device) a dense walk gives single elements (``cnt = 1``, ``grp = 0``), so faulting
  and device elements are handled exactly as in a sparse walk. So a dense walk moves one block
  per cycle while the cache hits (at most ``BLK >> ls`` elements).
- **Check walk with groups**: an ok group carries no faulting element, so the check walk passes
  it in one cycle (its ``last`` ends the walk); faulting elements come one per output, so the
  first faulting element, the pause of a masked pass 1 and pass 2 are exact, and ``k`` and
  ``tval`` are those of that element. A dense unmasked access without fault resolves after one
  cycle per block instead of one per element.
- **Indexed mode** (start with ``ix``): the walk has no multiplication phase; its index stream
  comes from the index reader (next section). E0 holds an address only once the index of its
  element has been taken: when E0 is empty, or moves on in that cycle, and the reader shows the
  next element's index, E0 is loaded with ``base + index`` (one 64-bit add from the slot the
  reader's output ring shows) and the index is taken. So with indices available and the cache
  hitting, the walk still moves one element per cycle.
- **Element stage E0** (element index i, address a): a misaligned element needs no translation;
  otherwise the cache hits when it is valid and its page number equals ``a >> 12``. A hit, or a
  misaligned element, loads the output register E1 when E1 is free or taken in that cycle, and
  E0 moves to element i + 1 (or i + c after a group). A miss raises a translation request for
  page ``a >> 12`` (held until the port takes it); when its response arrives the cache is filled
  and E0 hits in the next cycle. Misses cost the port arbitration, the MMU latency and two
  cycles.
- **Output E1** (registered): element index, virtual address, physical address
  ``{ppn, a[11:0]}``, misaligned, ok, page fault, access fault, idempotent, cacheable, last, and
  ``cnt``, ``grp``, ``blen`` (1, 0, 0 for a single element). The consumer takes it with a take
  signal.
- **Stop**: the walker stops before its end when its consumer has what it needs (the check
  walk's trap element). From the cycle after the stop it shows no element, and it raises no new
  request in the stop cycle; what follows depends only on whether a translation response is
  still to come after the stop cycle:

  =============================================================  ===================
  translation request in the stop cycle                          from the next cycle
  =============================================================  ===================
  none                                                           idle
  raised, not taken by the port in the stop cycle                withdrawn; idle
  raised and taken by the port in the stop cycle                 drains
  taken earlier, its response arrives in the stop cycle          idle
  taken earlier, its response does not arrive in the stop cycle  drains
  =============================================================  ===================

  A draining walker is busy, shows no element and raises no request; it is idle from the cycle
  after the response. So a stopped walker waits for exactly the responses still to come, none
  or one, and never for a response that has come (it would be busy for good, and every later
  walk of its kind would wait for it). **Kill**: when the entry it walks is killed (also in a
  stop cycle or while it drains), the walker is idle from the next cycle and its request in
  flight is dropped by the translation tracker: a request is not taken in its entry's kill cycle,
  and a response in that cycle or later is not delivered.

Index reader
------------

``pip_lsu_ixr`` reads the index operands of indexed accesses on ``o_rreq[2]`` (``RQ_LSU_IX``) in
three *index streams*, one per element walker (its *owner*): the check walk, the load access walk
and the store access walk. Each stream reads the index EGs of one walk at a time and gives its
element indices, in element order, to its owner's address generator; only the owner sees its
stream's output. The streams share the read port, so the walks of different indexed accesses
overlap: a younger access's check walk reads its indices while an older one's access walk runs.

**When indices are read (index readiness).** Index word w of an indexed instruction I is read
by I's check walk only when (a) every instruction older than I has left the IB, and (b) the
scheduler reports that no live scoreboard entry still has to write w (the *index query*, below).
(a) is the resolution step's *IB condition*: ``Cn`` equals I's tag (every older instruction is
committed) and ``i_ib_wait`` is high (the oldest IB entry waits, so it is I), in two consecutive
cycles; the second cycle covers the cycle in which the last older instruction has left the IB
but its scoreboard entry is not yet loaded (the scheduler loads it in the cycle after the IB
handshake). From then on every older writer of the index group is in the scoreboard or retired,
and every live entry is older than I (I is not issued before its resolution, and issue is in
order). So (a) and (b) together are the architecture's rule, "every older writer of the index
register, issued or still in the IB, has written it", with (a) stronger than its IB part: it
waits for the issue of every older instruction, not only of the writers of the group. A scan of
the older IB entries for writers of the group would need the write range of each of the
``IB_DEPTH`` entries of ``pip_hif`` compared against the group and is not built; (a) costs the
access the commit and issue of the older instructions, not their execution.

Once w is written by every older writer it does not change until I is done: an older writer
writes each word once (its write pointer has passed w), no younger instruction is issued before
I, and from I's issue its ``ROLE_VS2`` range (out of order: the whole index group) makes every
younger writer of the group wait (WAR) until I is done. So the access walks, which follow I's
resolution, read the same values with no query. The check stream queries every word of the
walk ``[vs, evl)`` before I resolves: after a stop at the trap element it goes on querying the
words it has not read, without reading them (*verification*), and the resolution step waits
until the check stream is idle. The load access walk, which walks ``[vs, evl)``, thus reads only
words that the query reported written; the store access walk walks ``[vs, vl)`` of the issued vl,
inside the check walk's elements.

**Waits.** Every wait of an index read points at an older instruction (architecture, "Flow
control and deadlock rules"): the query at older writers in the scoreboard; the IB condition at
the commit and issue of older instructions. None of those waits for I: an older instruction is
resolved before I (memory instructions in LIQ order, the others by the decoder), the host
commits it without I, and its issue needs a scoreboard entry (freed by retirements of older
instructions), and its unit's issue handshake (the LSU's ``o_iss_ready`` depends on its back-end
queues, which the back end drains, not on the front end). So the cycle "the access waits for
the writer's issue, the writer waits for the access's resolution" cannot form. The check stream
holds nothing an older instruction needs: the access walks of older indexed accesses have their
own streams, and the port request register is loaded only with a request that may be granted
(a check stream's request only once its word is reported written), so a held request never
waits for a writer. One shared stream would deadlock: an indexed load J, a writer W of v12 that
reads J's destination, and an indexed access I with index v12, in this order: I's check walk
would hold the reader while it waits for W, W waits for J's data, and J's access walk waits for
the reader. The load and store streams are separate for the same reason (an element load waits
for the B responses of every older store, which may be an indexed store whose access walk needs
its indices). A masked check walk that pauses for the final v0 holds only the check stream.

**Rate.** With M = 40 and one element per read, a sparse indexed load moves at most ``RT_ENTRIES /
M`` = 0.6 elements per cycle at Edge-DSP (24 read-table entries), its load access walk about
``evl / 0.6`` cycles; the check walk takes about one cycle per element plus its start. With one
stream serving the three walkers one walk at a time, a ``vluxei32.v`` at LMUL 4 (64 elements)
would cost about 64 + 107 cycles of index streaming per instruction, at most 0.37 elements per
cycle against the 0.5 of the architecture's targets. With a stream per walker the check walk of
the next access runs while the load access walk of the previous one waits for memory, and the
load rate is bound by the read table alone. The shared port carries at most one EG per cycle; a
walk consumes one EG per ``DB >> ei`` elements (8 at ``ei`` = 2 at Edge-DSP), so the three
streams rarely meet at the port.

Measured (``make test``, bench ``top_vpu`` test ``bench_index`` at Edge-DSP, 40-cycle memory):
``vluxei32.v`` 0.540 elements per cycle (0.262 when indices were read after the retirement of
every older instruction), and the first index read request of an EG 2 cycles after the index
writer's EG write (151 before). ``vsuxei32.v`` moves 0.186 elements per cycle (0.140 before): its
elements are single writes, at most ``WR_BURSTS / M`` = 0.2 per cycle whatever the index reads do.
The three streams were not synthesized (no ``make synth`` of ``pip_lsu`` after this change). By
construction a kill no longer reaches the port request's load or the extraction (a request
loaded in its walk's kill cycle is granted and dropped), and reaches per stream the same flops as
before (queue clear, credits, output valid); the kill of a walk's start cycle is registered.

**Start** (``start``, only while the owner's stream is idle): LIQ index, index register ``r``
(``ix_reg``), index EEW ``ei`` (``ix_eew``) and the owner's walk ``[f, n)``. The stream reads the
index words ``r * EGS_PER_REG + g``, ``g = g0 .. g1`` with ``g0 = (f << ei) >> log2 DB`` and ``g1
= ((n - 1) << ei) >> log2 DB`` (the EGs of the index group holding the indices of ``[f, n)``), in
increasing order; the first and last word are formed at the start and a word register counts up.

**Requests and credits.** Each stream has a credit counter of ``IXQ_DEPTH = VRF_RD_LAT + 2``
slots (its requests loaded and not yet popped: the request register, reads in flight and EGs
in its queue); a slot is taken when a request of the stream is loaded and returned when its EG
is popped. One request register drives ``o_rreq[2]``: valid, ``role = ROLE_VS2``, ``sb_id``,
``word``, and the owning stream; it is held, unchanged, until ``i_rgnt[2]`` (also after a stop or
a kill). It is loaded when it is empty or granted in that cycle, from the first stream, in the
order store, load, check (the access walks belong to older instructions than the check walk),
that has a word left, a free credit and, for the check stream, a positive query answer. One
request per cycle: a stream alone reads one EG per cycle, the check stream one per two cycles.

**Index query** (check stream only). ``o_ixq_valid`` and ``o_ixq_word`` are registers: the check
stream's next word while it has one. ``pip_sched`` checks it in that cycle against the
scoreboard state of the end of the cycle and answers in the next cycle from a flop
(``i_ixq_wait``, scheduler specification, "Index query"). The stream may request word w in a
cycle when the last cycle's query was for w (its word did not move in the last cycle) and
``i_ixq_wait`` is low; since a written word stays written while I is not issued, the one-cycle-old
answer is still true. So a word is requested at the earliest in the cycle after the writer's
write progress of it is reported (its query checks the state of the end of that cycle) and shown
on ``o_rreq[2]`` one cycle later: an index read request two cycles after the write. An EG holds
at least two indices (``DB >= 16``, ``ei <= 3``), so one EG per two cycles keeps the check walk at
one element per cycle.

The ``sb_id`` of an index read is only its age for the VRF arbiter: ``i_sb_head`` as it was when
the request was loaded, kept in the request register so that the request stays unchanged while
it waits (entries retire while indices are read). A read never names a scoreboard entry:
``pip_top`` marks every grant of ``RQ_LSU_IX`` as naming none (``i_rprog_nosb`` of ``pip_sched``,
see the scheduler specification, "Progress"); the index role is out of order, so a progress would
change nothing after issue either.

**Queues.** Index EGs arrive on ``i_rrsp[2]`` ``VRF_RD_LAT`` cycles after their grants, in grant
order; a shift register of the reads in flight records each read's stream and whether its data is
kept, and the EG is written into the FIFO of ``IXQ_DEPTH`` EGs of its stream. Three queues instead
of one: at Edge-DSP 3 x 5 x 256 bits (3,840 flops; 1,280 before), at Sensor-Hub 3 x 5 x 128.

**Extraction** (per stream, one element per cycle). Element c (from ``f`` up) takes bytes ``[(c <<
ei) mod DB, ((c << ei) mod DB) + 2^ei)`` of the stream's head EG (a DB-byte right shift of the EG
and a mask by ``ei``), zero-extended to 64 bits, into the stream's *output ring* of two slots
(valid, index, last element) when one of its slots is free at the start of the cycle. The head EG
is popped with its last element (``((c + 1) << ei) mod DB = 0``, or ``c = n - 1``). The ring
shows its older slot (``o_rsp`` valid and index, from the cycle after the element's extraction);
the owner's generator takes it (take) and forms ``base + index`` in its E0 in the next cycle.
After element ``n - 1`` is taken the stream is idle.

**Take.** A take empties the shown slot at the end of its cycle and moves the ring's read side to
the other slot; it reaches the ring's read pointer, its valid bits and the end of the walk, and
nothing else. The extraction, the pop of the head EG and the credits see only the ring's state at
the start of the cycle. The owner decides its take late in the cycle: E0 takes the next index
when it moves on, which it does when E1 is free or taken, and the store access walk's E1 is
taken by the element splitter after its data, W-queue and record conditions. A take that entered
the extraction would run on through the pop into the queue's count and the credit sum and into
the enables of the index register, one cycle's logic in series. The rate stays one element per
cycle: while the owner takes every cycle, one slot is shown and the other, taken in the cycle
before, is refilled (a ring of one slot refilled only at the start of a cycle would give one
element per two cycles). The latency is that of a single output register: an element extracted
into an empty ring is shown in the next cycle. The second slot (index, last element, valid) and
the two slot pointers cost 68 flops per stream.

**Timing.** Start in cycle t (the walk registers are loaded at the end of t). Access streams: the
first request is loaded in t+1 and shown from t+2, granted in t+2 at the earliest, its data
arrives in t+2+L (``L = VRF_RD_LAT``) and is queued, the first index is shown by the output ring
in t+4+L, E0 holds its address in t+5+L and, on a cache hit, the generator's output E1 shows the
element in t+6+L. The check stream queries its first word in t+1 and loads the request in t+2 at
the earliest, one cycle later throughout. Then one element per cycle while indices are queued
and the cache hits.

**Stop and kill.** A stop by the owner (the check walk stopping at its trap element, or at a kill
of its entry in its start cycle) or a kill of the owner's LIQ entry (``i_kill_vec``; a walk started
in its entry's kill cycle is ended in the next cycle) ends the stream's reading at once: its queue
and output ring are cleared at the end of that cycle, its credits return and no further
request of it is loaded. A stopped check stream whose entry is not killed goes on with
verification while words are left: it queries one word per two cycles and ends after the last
(it is busy until then). A request of the stream held in the request register stays until it is
granted (VRF requests are never withdrawn), and the data of every read of the stream granted but
not yet returned is dropped when it arrives. A stream is busy until its walk has ended, the
request register holds no request of it and no read of it is in flight; a new walk of its owner
waits for that. Dropped reads have no effect beyond their VRF port cycles: no progress, no
hazard, no data kept.

Check walk
----------

``pip_lsu_chk`` resolves an element access before commit: it walks the elements ``[vs, evl)``
with its address generator and finds the first faulting element. Its start is registered: the
walk parameters (base, stride, vstart, evl, EEW, vm, store, privilege, kind, LIQ index) are
loaded in every cycle in which the walk is idle and no start is pending, the start of the
resolution step (cycle t) is registered, and the generator starts from these registers in t+1
and holds its first address in t+2 (an empty entry resolves OK without a walk). It then takes one
element per cycle. A kill of the entry in t drops the start; a kill in t+1 stops the generator
and the index reader in t+2, before the generator has shown an element or raised a translation
request (assertion).

- Pass 1 ignores the mask. No faulting element: OK. The first faulting element ``k1`` of an
  unmasked access is the trap element: ``RESOL_TRAP``, ``elem = k1``, cause 4/6 if misaligned,
  else 13/15 (page fault) or 5/7 (access fault), ``tval = a(k1)``.
- A masked access whose pass 1 meets a faulting element ``k1`` stops there and waits for the
  final v0 (the retirement condition of the span accesses' masked scan, above). Pass 2 then
  continues from ``k1`` with the mask: the first active faulting element at or after ``k1`` is the
  trap element; none: OK. Inactive elements never fault.
- The walk stops at the trap element (its generator is stopped); the resolution is shown as
  described above, without waiting for a translation that the generator still drains ("Element
  address generator", Stop). The check walk is busy until its generator is idle, and the
  resolution step starts the next element access's check walk only then, so the drained
  response never reaches a later walk, and the check walk is busy after its trap element
  exactly as long as a response of its generator is still to come. A kill of the entry aborts
  the walk.
- An indexed access starts its check walk when the IB condition holds (every older instruction
  has left the IB, "Index reader"; the resolution step waits for it at the entry, then for an
  idle check stream) and reads its indices through the index reader (owner: check walk; stopped
  with the generator), each index word once the index query reports it written. A masked
  indexed access that meets a faulting element waits for the final v0 like a strided one (the
  retirement condition). The entry resolves when the check walk has decided and the check
  stream is idle (after a trap element, once it has verified the words it did not read). The
  resolution of an access of one element whose index is written is therefore shown at the
  earliest ``VRF_RD_LAT + 12`` cycles after the IB condition first holds (two cycles of the
  condition, the registered start, the check stream's timing above, three cycles from the
  deciding element), and one cycle later per further element while indices are queued and the
  cache hits.

So an element access is translated once element by element before commit (this walk), and again
by its access walk (loads: "Run-ahead reads", stores: "Store back end"); each walker skips
repeated pages with its own one-page cache. Both translations are equal because the host changes
no translation while ``o_mem_idle`` is low (host interface, "CSR rules for the host"): a
test bench that repairs or adds a page fault models that change, so it must wait until no element
access is in flight (otherwise an active element can fault in the access walk of a store,
which an assertion reports, or a load reads elements that the check walk found faulting).

Run-ahead reads (AR)
--------------------

The AR generator walks load entries in order (stores and loads without an ok page are passed in
one cycle each). For the current span load it walks the beats of the fetched span
``[s_lo, e_rel]`` in bursts: a burst runs from the current beat to the last beat of the span or
of the aligned 16-beat block (``16*DB`` bytes, a divisor of 4 KiB), whichever is first, so no
burst crosses 4 KiB. Beats of a page that is not ok are skipped (no AR). A burst is loaded into
the AR register when:

- the entry is *ordered* and no older overlapping store has outstanding writes (ordering matrix);
- its page is idempotent, or the entry is committed (device pages wait for commit; since the
  walk is in order, younger loads wait behind a device load);
- a read-table entry is free and the read data buffer has ``len + 1`` free slots.

Loading reserves both (the read-table entry becomes valid, the buffer tail advances) and
increments the entry's outstanding count. ``o_axi_ar*`` come from the AR register and stay stable
until ``i_axi_arready``: ARID = read-table index, ARLEN = beats - 1, ARSIZE = log2(DB), ARBURST =
INCR, ARCACHE = 1111 (cacheable), 0011 (idempotent, not cacheable) or 0000 (device), ARPROT =
{0, 1, priv != U}, ARLOCK = 0, ARQOS = 0. One AR per cycle.

**Element loads (load access walk).** For an element load the AR generator starts its address
generator over ``[vs, evl)`` when the entry is ordered, and gives every element one read data
buffer slot, in element order, one element per cycle. An indexed load starts its walk when it is
ordered, *resolved* (its check walk is over) and its load stream is idle; the walk reads the
indices again through the reader (owner: load access walk), also before commit:

- a misaligned element, an element on a page that is not ok, and an element that is not to be
  read (below) gets a *zero slot*: reserved valid, with no AR (its data is zero). Before the
  resolution these elements are inactive or at or past the trap element;
- an element on an idempotent ok page is read at once (run-ahead, also before commit, whether it
  is active or not: a read of an idempotent page has no side effect);
- an element on a device page waits until the entry is committed; it is then read in element
  order if it is below the resolved vl and active; an element at or past the resolved vl gets a
  zero slot. For a masked load (``vm = 0``) the v0 bit is final, and read, once the load is issued
  and is the oldest executing instruction (``i_sb_head`` equals the scoreboard entry recorded in
  the LIQ at issue); an inactive element gets a zero slot. Younger loads wait behind it.

A read of a single element is a narrow single-beat transfer: ARADDR = the element's physical
address, ARLEN = 0, ARSIZE = e, the other fields as for bursts; it takes one slot. A group of a
dense walk (always on an ok idempotent page, so read at once, active or not) is one INCR burst:
ARADDR = the physical address of its first beat (``pa`` with the low ``log2 DB`` bits clear),
ARLEN = ``blen``, ARSIZE = log2(DB); it takes ``blen + 1`` slots, marked *group slots* (one per
beat), and its read-table entry records the first beat's physical address. A read is loaded into
the AR register when no older overlapping store has outstanding writes, a read-table entry is
free, the read data buffer has a free slot for each of its beats and the AR register is free or
accepted; a zero slot needs only the free slot. The walk of an element load ends with its last
element; a kill that reaches it stops its generator. So the read data buffer bounds the beats
read ahead (``RDB_BEATS``), and the read table the transfers outstanding (``RT_ENTRIES``): with
memory latency M, a sparse load moves at most ``RT_ENTRIES / M`` elements per cycle, and a dense
load is bound by the R channel (one beat per cycle, ``DB >> ls`` elements per beat) as long as
``RT_ENTRIES`` bursts of ``blen + 1`` beats cover M (at ``vlse32`` with stride 8 at Edge-DSP:
16-beat bursts, 4 elements per beat, port bound 4 elements per cycle).

Read table and read data buffer
-------------------------------

- Read table: ``RT_ENTRIES`` entries (ARID = index): valid, killed, narrow, LIQ index, first
  buffer slot, beat count, and for a narrow read its physical address. R beats
  (``o_axi_rready`` = 1) of entry i are written to slot ``first + count``; RLAST frees the entry
  and decrements the LIQ entry's outstanding count (unless killed). When the count reaches zero
  and the AR walk is done, the load is *memory done*. An errored narrow beat (RRESP[1] set) is
  written with the transfer's physical address in place of its data (zero-extended), and an
  errored beat of a group burst with the physical address of that beat (recorded first beat plus
  the beats received times DB), which the load aligner reports (its data is zero in any case).
- Kill: entries of killed instructions are marked killed; their beats are not written and the
  entry is freed by its RLAST. The buffer tail moves back to the slot reserved first by the
  oldest killed load, so killed slots are free at once: the AR generator records the buffer tail
  of each entry in the first cycle in which its walk is at the entry (not while the walk waits at
  the tail of a full LIQ, whose index is that of the head entry), and a kill of the entry the walk
  has only just reached keeps the current tail.
- Read data buffer: ``RDB_BEATS`` slots in ``pip_ram_1r1w`` banks of ``AXI_DATA_W`` bits and at
  most 128 rows, the deepest 1R1W macro (slot = bank, row; one bank at Sensor-Hub, two at
  Edge-DSP; the bank of a release, registered, selects the read data; the MBIST port owns every
  bank, writes the addressed one and reads back the bank of its last read), and per slot
  in flops a valid bit, the 2-bit response, a zero bit, a group bit (a beat of a dense group
  burst; shown for the head slot in the cycle of its release decision) and the element's byte
  offset in the beat (``log2 DB`` bits; 0 for bursts). Slots are reserved in AR order (valid bits of reserved slots
  are cleared at reservation, those of zero slots set), written in any order, released in order
  at the head (read data, response, zero bit and offset one cycle after the release). Since AR
  order is the program order of loads, the head slot always belongs to the oldest unfinished
  load.

Queue and buffer sizes
----------------------

Each depth covers the loop named here (``L`` = ``VRF_RD_LAT`` = 3; M = memory latency from the
AR handshake to the first R beat).

- **Read data buffer** (``RDB_BEATS``, 256 / 128, from the configuration): a slot is reserved
  when its AR is loaded (cycle a), the AR handshake is a+1 at the earliest, the beat arrives in
  a+1+M, is registered at the port and written at the end of a+2+M, and is released at the head
  in a+3+M at the earliest: a slot is held M + 4 cycles, so full R rate needs M + 4 slots, and
  B bursts of 16 beats in flight need 16 * B slots. The requirements ask for memory latencies of
  40 to 200 cycles with 24 read bursts in flight at Edge-DSP and 8 outstanding at Sensor-Hub.

  - Edge-DSP: full rate at M = 200 needs 204 slots; 256 (a power of two: the slot pointers wrap)
    give full rate up to M = 252. 24 bursts of 16 beats (384 slots) would add nothing: at full
    rate a 16-beat burst is in flight for M + 16 cycles, so only (M + 16) / 16, 13.5 at M = 200,
    are in flight in steady state, and the R channel, not the buffer, is the limit; the read
    table's 24 entries serve shorter transfers (single-element reads, short bursts).
  - Sensor-Hub: its read table holds 8 bursts, so no buffer gives full rate at M = 200 (it would
    need 13 bursts of 16 beats); 128 slots hold the 8 bursts of 16 beats of the longest burst
    (a dense strided load; a unit-stride access is at most 8 beats there, 8 registers of 128
    bits). A stream of 8-beat unit-stride bursts then reads at most 8 * 8 beats per round trip
    of M + 8 cycles and more, about 0.3 beats per cycle at M = 200: the requirements' read bursts
    outstanding bound it, not the buffer.
  - Measured by the LSU bench (tests ``perf`` and ``perf200``, 48 vle32.v at LMUL 8, fixed
    latency; test plan, "Vector LSU"): Edge-DSP R busy 100 % at M = 40 and M = 200;
    Sensor-Hub 100 % at M = 40 and 33.0 % at M = 200, with 8 read bursts in flight at once
    (7.4 on average).

  The architecture gives 64 and 16 beats; they covered M up to 60 at Edge-DSP (R rate
  min(1, 64 / (M + 4)): 0.31 at M = 200) and one 16-beat burst at Sensor-Hub (two 8-beat
  unit-stride bursts in flight, 16 / (M + 4) beats per cycle). This sizing is a deviation from
  the architecture's table, listed in the known-issues list. Cost (common-cells specification,
  "Flop or macro"): the RAM is split into banks of at most 128 rows, the deepest 1R1W macro;
  Edge-DSP 2 banks of 128 x 256 bits, 8 fakeregfile_128x64 (3,718 um^2 of footprint, against
  1,582 for 4 fakeregfile_64x64), Sensor-Hub 128 x 128 bits, 2 fakeregfile_128x64 (929 um^2,
  against 629 for 3 fakeregfile_32x46). The per-slot flops (valid, response, zero, group bit,
  offset: 10 bits at Edge-DSP, 9 at Sensor-Hub) grow by 1,920 and 1,008 bits, about 1,480 and
  780 um^2 at the flop array's 0.77 um^2 per bit; the reservation compare (one per slot) and
  the head selects grow in proportion. In all about 3,600 um^2 more at Edge-DSP and 1,100 um^2
  at Sensor-Hub, estimated from the RAM rule's figures, not synthesized. The bank of a release
  is registered with it and selects the read data (one 2:1 multiplexer after the macros at
  Edge-DSP, none at Sensor-Hub).
- **Read table** (``RT_ENTRIES``, 24 / 8): the bursts in flight, from the configuration; the
  table also bounds single-element reads to ``RT_ENTRIES / M`` per cycle (group bursts of a
  dense load count as bursts).
- **LIQ** (``LIQ_DEPTH`` = ``IB_DEPTH``): every memory instruction from acceptance to back-end
  done and memory done; at most ``IB_DEPTH`` instructions are in the IB, so run-ahead never
  waits for a LIQ entry before it would wait for the IB. A stream of loads has at most
  ``LIQ_DEPTH`` loads' reads in flight: 16 loads of 16 beats at Edge-DSP (the buffer's 256
  beats), 8 of 8 beats at Sensor-Hub.
- **Store data and its descriptions, old destination** (``VRF_RD_LAT + 3`` = 6): a slot is
  reserved when the request register is loaded (t), the request is granted in t+1 at the
  earliest, its data arrives in t+1+L and is consumed by the aligner or merge in t+2+L at the
  earliest: held L + 3 cycles, so one EG per cycle needs L + 3 slots.
- **Index queues** (``IXQ_DEPTH`` = ``VRF_RD_LAT + 2`` per stream): a slot is taken when the
  stream's request is loaded (t), granted in t+1 at the earliest, its data queued at the end of
  t+1+L, popped in t+2+L at the earliest and free for a load from t+3+L: L + 2 slots give a
  stream L + 2 EGs per L + 3 cycles, more than the one EG per two cycles that a walk consumes at
  most (an EG holds at least two indices; "Index reader").
- **Stage queues of 4 entries** (issue queues of the load and store paths, aligned EGs, op
  queue, W queue, element records, W descriptors): not re-derived here; they decouple stages
  that each move one EG or element per cycle.

Load back end
-------------

Issued loads enter two queues (beat stream, EG stepper). Per load:

- Fetched span ``[vs*EEW, evl*EEW)`` of the image (the front end's), EGs ``j0 .. j1`` with
  ``j0 = (vs << e) >> log2 DB``, ``n_eg = j1 - j0 + 1``; beats ``r0 .. r1`` of the two-page window
  (``r = offset >> log2 DB``), ``n_real = r1 - r0 + 1``; ``o = base mod DB``.
- **Beat stream** (1 per cycle): for each beat, a real beat of an ok page releases the buffer
  head (waiting until its slot is valid); a beat of a page that is not ok is a zero beat with no
  slot. An errored beat (RRESP = SLVERR/DECERR) becomes zero data and reports a bus error.
  If ``o != 0`` and ``lead = (o + (vs << e) mod DB) >= DB`` is clear, one more zero beat may be
  needed after the last real one (``trail``): the stream has ``n_eg + (o != 0 && !lead ? 1 : 0)``
  beats in total when ``o != 0``, ``n_eg`` when ``o = 0``.
- **Aligner** (the cycle after the release): EG j = bytes ``[o, DB)`` of beat ``j + c`` followed
  by bytes ``[0, o)`` of beat ``j + c + 1`` (a DLEN byte rotation of two beats; ``c`` constant per
  instruction). With ``o = 0`` each beat is one EG. With ``o != 0`` the first beat produces an EG
  only if ``lead`` is set; every later beat produces one. Aligned EGs go into a 4-entry queue.
- **EG stepper** (1 EG per cycle): for j = j0 .. j1 the stepper forms the op: written when
  ``vs < vl`` and ``j <= jb1`` (``jb1`` = EG of element vl-1 of the issued vl), word
  ``vd * EGS_PER_REG + j``, per-byte body (``vs <= i < vl``) and tail (``i >= vl``) masks,
  ``lane_we`` (a lane is written when it holds a body byte or an agnostic tail byte), and
  ``needs_old`` (a written lane holds a prestart byte, an undisturbed tail byte, or any body byte
  of a masked instruction with ``vma = 0``). The op is checked on ``o_hz_req[0]`` (write word),
  then pushed to a 4-entry op queue; with ``needs_old`` it also requests the old destination on
  ``o_rreq[1]`` (role ``ROLE_VS3``, held until granted; data ``VRF_RD_LAT`` cycles after the
  grant into a queue of ``VRF_RD_LAT + 3`` EGs). EGs past ``jb1`` (a partial instruction) are drain-only ops. An instruction
  with no fetched EG has a single completion op.
- **Merge** (fires when its inputs are at the queue heads and, for a token, a result credit is
  available): per byte, active = body and (vm or v0 bit of the element); ``be_new`` = active;
  ``be_one`` = (body, inactive, vma) or (tail and (vta or a mask load that is not partial));
  ``data`` = aligned EG
  (zero for errored beats). The v0 bits are read here, after the hazard check passed, so they
  are final. The token (``o_res``, registered) goes out in the next cycle. The last op carries
  ``last``; a drain-only last op becomes a completion token (no lane). The last op also waits
  while a bus-error check of its load is in progress (see "Errors"). One token per cycle.
  Prestart bytes and undisturbed bytes come from the old destination; a lane without a written
  byte is not enabled.

Latency: an EG whose beat is in the buffer at the head: release (t), aligner (t+1), aligned
queue (t+2) and merge in t+2 if its op is there, ``o_res`` in t+3. The stepper runs ahead, so in
steady state one EG per cycle reaches ``o_res``.

**Element loads.** The EG stepper and the merge are those above (EGs ``j0 .. j1`` of
``[vs, evl)``, written up to ``jb1`` of the issued vl). The beat stream walks the elements of
``[vs, evl)`` in element order and releases one slot per cycle (waiting until the head slot is
valid; zero slots are valid at once): a slot that is not a group slot carries one element; a
group slot (dense load, the head slot's group bit) carries the ``c = min(evl - i, ((DB - 1 - p)
>> ls) + 1)`` elements from the current element i, where ``p`` = ``(base + i * stride) mod DB`` is
kept by the stream itself (``(base + (vs << ls)) mod DB`` at the start, plus ``c << ls`` after a
group slot, plus ``stride`` after a single element, modulo DB): exactly the elements that the
generator put into that beat. The stream ends after element ``evl - 1``. In the next cycle the
aligner places the slot's elements:

- a single element: its bytes move from its offset ``ofs`` in the beat to its offset ``(i << e)
  mod DB`` in the EG (a DB-byte rotation by ``(ofs - (i << e)) mod DB``);
- a group slot: the beat is rotated right by ``p`` (element m at byte ``m << ls``), compacted
  (byte ``(m << e) + b`` of the result is byte ``(m << ls) + b``, a fixed selection per ratio
  ``ls - e`` and EEW), and rotated left by ``(i << e) mod DB``, so element ``i + m`` lands at its
  EG offset ``((i + m) << e) mod DB``; the ``c << e`` bytes from that offset (modulo DB) are the
  slot's.

The slot's bytes are merged into the EG being assembled; bytes that wrap past the EG's end
belong to the next EG (a group slot's elements can straddle an EG boundary) and start it. An EG
is pushed into the aligned queue when its last element is placed (the last of the EG or of
``[vs, evl)``); when a slot completes one EG and also holds the walk's last element in the next,
the second EG is pushed in the following cycle and the stream waits one cycle. So the stream
makes exactly ``n_eg`` EGs and a dense load one EG per ``2^(ls - e)`` beats; bytes of elements
outside ``[vs, evl)`` in the first and last EG are undefined (the merge does not use them). A
zero slot or an errored beat gives zero bytes. An errored single element reports a bus error
with its physical address (see "Read table and read data buffer"). An errored group slot is one
candidate of the bus-error check: its body elements ``i .. min(i + c, vl) - 1`` (vl as issued),
element ``i + m`` at the beat's physical address plus ``p + (m << ls)``, all in that beat; the
check scans them in element order. Elements at or past the issued vl of a partial load are
drained like the beats of a span load, and their bus errors are not reported.

Store back end
--------------

Issued stores enter four queues (data reads, aligner, bursts, completion); element stores also
enter the element queue of ``pip_lsu_ste`` (below).

- **Data reads** (1 EG per cycle): for EGs ``jb0 .. jb1`` of the body ``[vs, vl)`` of the issued
  vl: hazard check on ``o_hz_req[1]`` (``rd_valid[ROLE_VS3]``, word ``vd * EGS_PER_REG + j``),
  then a read on ``o_rreq[0]`` (``RQ_LSU_ST``, ``ROLE_VS3``), held until granted; data ``VRF_RD_LAT``
  cycles after the grant. A data-queue slot is reserved at the request. The description of each
  requested EG (body bytes, EG index, EEW, first/last, alignment) is stored once, in a
  description queue of ``VRF_RD_LAT + 3`` entries written at the request and read with the EG's
  data at the data-queue head; the data queue (``VRF_RD_LAT + 3`` EGs) holds data only.
- **Aligner** (span stores): beat r = bytes ``[DB-o, DB)`` of EG ``r - c - 1`` followed by bytes
  ``[0, DB-o)`` of EG ``r - c`` (inverse rotation); WSTRB per byte = active body element byte (v0
  read when the data arrives). With ``o != 0`` the first EG produces a beat only if ``lead`` is
  clear, and one zero EG is appended when the span needs one more beat. Beats go to a 4-entry W
  queue.
- **Bursts** (pip_lsu_wr, span stores): the same 16-beat block split as reads over the store's
  beat span ``[s_lo, s_lo + (vl - vs) * EEW - 1]``; a burst is loaded into the AW register when no
  older overlapping load is still receiving data, and a write-table entry is free
  (``WR_BURSTS``). Bursts of pages that are not ok (all their elements are inactive) are
  skipped: no AW, their W beats are dropped. AWID = low bits of the physical page number, so two
  writes that may overlap (same 4 KiB page) share an ID and stay ordered. AW attributes as for
  AR.
- **Element stores** (``pip_lsu_ste``): the store access walk starts its address generator over
  the body ``[vs, vl)`` of the issued vl when the store reaches the head of the element queue (so
  it runs ahead of the data); an indexed store also waits for an idle store stream of the index
  reader (it is idle, or draining the reads of the previous store's walk) and reads its indices
  through it (owner: store access walk). The element splitter takes, in element order, the
  element's address from
  the generator and its data from the data-queue head EG (popped with the EG's last body
  element); the last popped EG is kept in a register (*previous EG*): active = ``vm`` or the
  element's v0 bit (read after the data's hazard check, so final). The store's EEW, its kind
  (segment store or not), the stride class of its beats and ``vm`` are registered at the walk's
  start from the element queue's head and its LIQ entry, which stay unchanged until the walk
  ends: the splitter's take decision starts at those registers, the generator's output and the
  splitter's own state, not behind the queue's and the LIQ's read multiplexers. The take of the
  generator that follows it reaches the store stream of the index reader only at its output
  ring's read side (section "Index reader", "Take").

  - A single element (one per cycle): an active element makes one W beat: its bytes rotated from
    offset ``(i << e) mod DB`` to the lane offset ``pa mod DB`` (a DB-byte rotation), WSTRB = its
    ``2^e`` bytes there; the beat enters the W queue. It makes one element record (physical
    address, e, active, last, page attributes, group 0) in a 4-entry queue to ``pip_lsu_wr``.
  - A group (dense store, ``blen + 1`` beats): the splitter makes one W beat per beat of the
    group, one per cycle, whatever the mask, and one element record for the group (group 1,
    ``blen``, the physical address of its first beat, always active) with its first beat. Beat b carries the ``c = min(rest, ((DB - 1 - p) >> ls) + 1)`` elements
    from the current element i (``p`` = its beat offset, ``rest`` = the group's elements left):
    the data EGs are rotated right by ``(i << e) mod DB`` over the pair {head EG, previous EG}
    (element ``i + m`` at byte ``m << e``), expanded (byte ``(m << ls) + b`` of the beat is byte
    ``(m << e) + b``, the inverse selection of the load aligner) and rotated left by ``p``; WSTRB
    = the bytes of the active elements among them. When the beat's elements end past the head
    EG (they straddle an EG boundary), the head EG is first popped into the previous-EG register
    (one cycle, no beat) and the beat is made from the pair in the next cycle. A beat whose
    elements are all inactive has WSTRB 0 (it writes nothing; a group burst is written whatever
    the mask, so no range of v0 bits is reduced for it).
  An active element is never on a page that is not ok (the check walk resolved it; assertion).
- **Element writes** (pip_lsu_wr): per element record in order: an active element loads the AW
  register (AWADDR = its physical address, AWLEN = 0, AWSIZE = e, AWID = low bits of the physical
  page number, attributes as for AR) under the same conditions as a burst, with a one-beat W
  descriptor; a group record loads one INCR burst (AWADDR = its first beat, AWLEN = ``blen``,
  AWSIZE = log2(DB)) under the same conditions, with a descriptor of ``blen + 1`` beats; an
  inactive record (element or segment piece) makes no transfer (an inactive last record makes a
  descriptor without beats that ends the store's walk; see "End of an element store"). So at
  most ``WR_BURSTS`` element writes or group bursts are outstanding: with B latency M, a sparse
  store moves at most ``WR_BURSTS / M`` elements per cycle, a dense store up to the W port bound
  (``DB >> ls`` elements per beat) while ``WR_BURSTS`` bursts of ``blen + 1`` beats cover M.
  Writes of the same page keep element order (same AWID), so a later element wins where elements
  overlap (stride 0, or stride smaller than EEW).
- **W**: beats are sent in AW order, each burst's beats only after its AW handshake, with WLAST
  on the burst's last beat (every beat of an element write). The last descriptor of a store
  marks its walk done.
- **B** (``o_axi_bready`` = 1): a response of ID x completes the oldest outstanding burst with ID
  x (the write table keeps, per entry, the older entries of the same ID). SLVERR/DECERR report a
  bus error (the address of the store's first active element in the burst, write; see
  "Errors"). The store is *memory done* when all its bursts are walked
  and acknowledged.
- **End of an element store.** Three events end an element store: its walk in ``pip_lsu_ste``
  takes the last element or piece; ``pip_lsu_wr`` takes the record that carries ``last``, pops
  the store from its burst queue and pushes the store's last descriptor; that descriptor leaves
  the W path, which marks the store's walk done in the LIQ. Memory done, the completion and the
  release of the LIQ entry follow the last of them. Until it takes the last element or piece,
  the splitter reads the store's LIQ entry (EEW, nf, kind, stride, base) and its data EGs, so
  the walk-done mark must not come earlier: the entry would be freed and allocated to a younger
  instruction while the walk runs, the walk would go on with that instruction's snapshot, and
  ``pip_lsu_wr`` would take the records it still makes for those of the next store. When a
  record is pushed orders the three events:

  - A record with a transfer (an active element, a group, a piece of an active segment) is
    pushed with its first W beat. Its AW goes ahead of its W beats, and a group (up to 16
    beats) or a piece (up to 5 beats at Sensor-Hub) can have more beats than the 4-entry W
    queue holds, so the record cannot wait for its last beat. Its descriptor leaves the W path
    with its last beat, which the splitter makes in the cycle the walk takes the element, group
    or piece, and which leaves the W queue one cycle later at the earliest. The splitter makes exactly the
    ``blen + 1`` beats of the record (a piece of an active segment is EEW-aligned, so its beats
    are those the generator counts), so no descriptor takes another record's beats.
  - A record without a transfer (an inactive element; a piece of an inactive segment, which the
    splitter steps one beat per cycle without W beats, up to five beats) is pushed in the cycle
    the walk takes the element or piece: with the piece's last beat. ``pip_lsu_wr`` takes it
    one cycle later at the earliest. Each beat of such a piece waits while the element-record
    queue is full (not only its last one, which keeps the count of the piece's remaining fields
    off the beat condition).

  So a store's walk is marked done at least one cycle after its walk took the last element or
  piece, and so after its last data EG (the walk takes it only with that EG's data): a completed
  store has read all its data and sent every W beat of its writes, and the walk never reads a LIQ entry that
  its store has released. No record of a walk follows the record that ends its store.
- **Completion**: stores complete in order: when the oldest store's walk is done (its last
  descriptor popped: every AW issued and every W beat sent, or dropped for a skipped burst), a
  completion token (no lane, ``last``, word 0) is sent; it has priority over a load token in the
  same cycle. The write responses may still be outstanding (host interface, "Completion": a
  completed store has read all its data and sent every W beat of its writes). Everything that must wait for them
  waits on the LIQ entry, which stays until the store is memory done (its last B response
  counted): the ordering matrix (a younger overlapping load), the tag table of the scalar ordering
  handshake, the bus-error event and ``o_idle`` (quiesce). So a store holds its scoreboard entry,
  and with in-order retirement every younger instruction's, for its data reads and W beats only,
  not for the memory's write latency: with completion at the last B response, the 8 scoreboard
  entries covered about 2.7 iterations of the chained vle32.v / vfmul.vf / vse32.v loop against a
  write latency of 40 cycles after the last W beat, one iteration per about 29 cycles, 0.554 of
  the port bound (``bench_chain``; 0.941 with this rule). The completion queue of ``pip_lsu_wr``
  holds each issued store from its issue to its completion, a loop of the data reads and the W
  beats; it has ``SB_DEPTH`` entries: an executing store holds a scoreboard entry, so the queue
  never limits the stores in flight below the scheduler's limit.

Result port: one ``pip_credit_cnt`` of ``RESQ_DEPTH`` credits; a token is registered into
``o_res`` in the cycle after its credit is taken, so with the writeback's credit return (pulse
two cycles after the push) four credits sustain one token per cycle.

Ordering among vector accesses
------------------------------

At resolution, entry i's row of the ordering matrix marks every older LIQ entry of the other kind
(load vs store) whose physical byte range overlaps i's: for each pair of ok pages, same physical
page and intersecting in-page offset ranges. A load's AR walk waits while any marked store is
not memory done; a store's AW waits while any marked load is not memory done. Columns of freed
entries are cleared. All waits point at older instructions. Overlap between two loads, or two
stores, needs no wait (same-page writes share an AWID).

An element access (strided or indexed) has no span: its ordering range is *everything*. Its row
marks every older entry of the other kind, and the row of every younger entry of the other kind
marks it, whatever the pages. So an element load waits for the B responses of every older store,
an element store for the data of every older load, and a younger access of the other kind for the
element access.

Duplicate indices in an indexed store (elements writing the same bytes) keep program order at the
memory: the elements are written in element order, and writes to the same physical page carry the
same AWID, so AXI keeps their order whatever the order of the B responses of other IDs; the last
element wins. Two elements on different physical pages never overlap.

Indexed accesses: operands and hazards
--------------------------------------

- The decoder describes the index operand in the vs2 fields (``vs2``, ``eew_vs2``, ``emul_vs2``,
  ``vs2_rd = 1``, ``nonseq_vs2 = 1``); the scheduler keeps it as the read range of role
  ``ROLE_VS2``, out of order: the whole index group, from the instruction's issue until it is
  done. No read progress is reported for it (see "Index reader").
- The LSU checks load EG writes (``o_hz_req[0]``) and store data reads (``o_hz_req[1]``,
  ``ROLE_VS3``) of indexed accesses exactly as for every access. Index reads are not presented on
  ``o_hz_req``: the check walk's index reads wait for the IB condition and the index query
  (``o_ixq_*``, ``i_ixq_wait``; "Index reader", "When indices are read"), which gives the RAW rule
  against every older writer, and the access walks' reads follow the check walk's, of words that
  no instruction writes before the access is done. Index operands thus chain on their writer at
  EG granularity: the first index read request of an EG two cycles after its write.
- Destination overlapping the index group (a load with ``vd = vs2``, or the other overlaps the
  RISC-V "V" Vector Extension 1.0 allows, section 5.2): a load writes EG j of vd only after the
  memory data of all its elements, hence after their indices were read; every index byte that EG j
  overwrites belongs to an element at or below the last element of EG j, so every index is read
  before it is overwritten. The check walk runs before commit and writes nothing.
- Flush or kill of an indexed instruction whose index reads are in flight (only possible before
  commit: the check walk, or the load access walk of a load): the walker's generator is idle from
  the next cycle, the index reader ends the walk as described under "Stop and kill" (its held
  request is granted and dropped, data in flight is dropped), the LIQ entry is freed in the kill
  cycle as for every access, and the walker's next indexed walk starts once its stream is idle
  (a check stream in verification ends at the kill as well). A killed
  load's element reads already issued drain through the read table as for strided loads.

Scalar ordering handshake
-------------------------

A tag table of ``2*IB_DEPTH`` entries (pending store, pending load, committed) tracks every
vector memory instruction from its dispatch (``i_dmem_*``, set at the end of the dispatch cycle)
until the one event that ends it, applied in the cycle in which it happens: its kill; for a
load, its ordering end (the first cycle in which its LIQ entry is memory done, all its beats
received, or the load is done; see "LSU instruction queue (LIQ)"); for a store, its completion
(``i_cpl_*``). The event is applied by the instruction's tag, which names no other instruction
then: the instruction has not completed before its event, and tags of instructions in flight
are unique (host interface, "Instruction tags"). A load done in cycle t ends in t+1 (the LIQ's
done bit) at the latest; its token is on ``o_res`` in t+1 and its tag is dispatched again only
after the writeback has retired it, so never before t+2. After the event nothing of the
instruction is read or applied by tag any longer: its LIQ entry can outlive its completion, the
host may dispatch a new instruction with its tag, and that instruction's table entry is its
own. A completed store stands in the table through its LIQ entry (``o_wr_wait`` of the LIQ:
valid, a store, done, transfers outstanding), not by tag, until its last B response is counted;
a completed load needs nothing further (it has all its data). The condition for a request (tag
T, store bit) is: no completed store waiting for write responses, no pending store at or older
than T and, for ``i_ord_store``, no pending load at or older than it. A completed store is
committed, and the host commits in program order, so it is older than the scalar access:
waiting for every completed store is exact, not only safe (host interface, "Ordering
handshake").

Assertions: every ending event finds its instruction pending in the table (a load's ordering
end its pending-load bit, a store's completion its pending-store bit), so no event clears a bit
twice or clears the bit of an instruction of the other kind; and a dispatch never shares its
tag with a LIQ entry whose end is still to come (``o_ord_open``), so no later event of an older
instruction can clear the new instruction's bit. Together with the dispatch check (a dispatched
tag is not pending), every bit is cleared by the event of the instruction that set it.

The answer is pipelined: in cycle t the condition of the request presented in t is evaluated
over the table as it will be in t+1 (the registered table without the entries that end or are
killed in t, with the store completing in t as waiting for write responses unless it is memory
done, and with the entry dispatched in t, which is the youngest of t+1 and so is at or older
than T only when T names it; when T equals ``i_disp_tag`` it names that dispatch, and every
other tracked entry is older) with one 5-bit age compare per tag and an OR, and registered with
the request's tag and store bit. The ages are taken relative to ``i_disp_tag`` of t; one
dispatch shifts every age by one, which keeps their order. In t+1, ``o_ord_ready`` =
``i_ord_valid`` and the registered result and the presented tag and store bit equal the
registered ones (a 5-bit compare: the only path from ``i_ord_*`` to ``o_ord_ready``). So for a
request held since t the answer in t+1 is the condition over the table of t+1, exactly as a
combinational answer from the registered table would be; a request presented for the first time
(or changed) is answered from its second cycle.

Timing: a last B response on the AXI port in cycle b is registered, matched in b+1, makes the
store memory done in b+2 (its entry no longer waits for write responses), so ``o_ord_ready``
rises in b+3 (the condition holds from b+2: two cycles after the response, one of them the port
register; the host interface allows the delay); a last R beat of a load in cycle t likewise lets
a waiting scalar store proceed from t+3; a new request whose condition already holds is answered
in its second cycle. A store dispatched in cycle t is in the table from t+1, the first cycle in
which the host can name it. The condition never falls for a held request.

Errors
------

- Translation faults and misaligned element addresses are precise (resolution). A partial
  instruction (``i_iss.vl`` = k) writes only elements ``[vs, k)``; beats fetched past k are
  drained.
- SLVERR/DECERR: the instruction completes; bytes of an errored read beat are written as zero;
  errored write bursts are not retried. ``o_buserr`` pulses (registered) with ``addr``,
  ``resp``, ``write`` and the instruction's ``pc``. A store completes at its last W beat, before
  its write responses ("Store back end", "Completion"), so its event may follow its completion
  by up to the memory's write response time; its LIQ entry, and so its PC, stays until its last
  B response is counted.
- **Errored element.** An element is *errored* when it belongs to the executed body
  ``[vs, vl)`` (vl as issued: the trap element or the trimmed vl of a partial or trimmed
  instruction), is active (``vm = 1`` or its v0 bit set), and its bytes were carried by an
  errored transfer: a read beat with RRESP = SLVERR/DECERR (every element of a span load whose
  bytes lie in the beat, every element of a group beat of a dense load; the element of an
  element read), or a write whose B response is SLVERR/DECERR (every element with a strobed byte
  in the burst, a group burst of a dense store included, or the element of an element write;
  inactive elements are not written, so they carry no strobe). The transfer granularity is
  AXI's: a response applies to the whole beat or burst.
- **Event address.** ``addr`` is the physical byte address of the first errored element, in
  element order, of the errored transfer; a transfer that carries no errored element (only
  inactive or prestart elements, or only elements at or past vl) reports nothing. Each
  instruction reports one event, its first: a load the first errored element in element order
  (beats and element reads are checked in order), a store its first errored B response that
  carries an errored element (B responses of different IDs may return in any order, so with
  two errored writes of one store the earlier response is reported, which need not hold the
  lower element). For a store the errored transfer is a whole burst (or element write): a B
  response names no byte, so the LSU cannot know which bytes the slave refused, and ``addr`` is
  the first active element of the first errored burst, which is its first strobed byte, whether
  or not that element's own bytes are among the refused ones. This is the architecture's "first
  errored element's byte address" at the granularity a write response has. The top-level
  scoreboard checks it against the bursts that the AXI monitor sees: the first errored B
  response after the store's commit whose burst byte range holds an active body element of the
  store (the reference model's element addresses) gives the expected response and, as the
  address, the first such element in element order.
- **Load check** (``pip_lsu_lerr``): every errored slot of the body is one candidate: a span
  beat, an element read, a group slot of a dense load (its body elements, see "Element loads")
  or a slot of a strided or indexed segment load (its segment). A candidate is taken at the
  aligner (the cycle after its release); the beat stream releases a slot only while no check is
  in progress and waits while one runs, so the check is idle when the candidate comes. A masked
  load's candidate waits until v0 is final (the load is the oldest executing instruction,
  ``i_sb_head``). Then the element range is formed (span beat at window beat r: window bytes
  ``[r*DB, r*DB + DB)`` intersected with the body bytes ``[s_lo, s_lo + ((vl - vs) << e))``;
  element of window byte w: ``vs + ((w - s_lo) >> e)``; an element candidate names its range)
  and scanned one element per cycle for the first active one; its address is ``{ppn of page
  w[12], w[11:0]}`` with ``w = s_lo + ((i - vs) << e)``, or the element's physical address (an
  element read's is carried in the errored slot, see "Read table and read data buffer"; element
  ``i + m`` of a group slot is at its first element's address plus ``m << ls``). The check's
  event register is loaded at the end of the cycle in which the element is found and
  ``o_buserr`` shows the event one cycle later; a check takes at most ``DB + 4`` cycles after v0
  is final (the cycle in which the wait ends, one cycle to form the range, two for the segment
  index of its first element, whose v0 bit is the mask bit, see "Segment accesses", and one per
  element scanned: at most DB, the elements of one beat).
- **Completion after the check.** The load's last op waits in the merge while a check of that
  load is in progress (``pip_lsu_lerr``'s busy flag and LIQ index, registered). A candidate is
  taken in the aligner cycle of its slot, and the load's last EG is pushed into the aligned
  queue in the aligner cycle of its last slot or later and reaches the merge one cycle after
  its push at the earliest, so every candidate of a load is in the check before the load's last
  op can fire. Hence:

  - the event comes first: found in cycle t, ``o_buserr`` in t+1, the last op at t+1 at the
    earliest and its token on ``o_res`` in t+2, so the load's completion follows its event;
  - the wait for v0 ends: the load has not sent its last token, so it is still in the
    scoreboard (which retires an instruction after its last write), and the older instructions
    never wait for it (their waits point at older instructions or at the memory system, and the
    merge, the result credits and the oldest-first arbiters serve them first), so they retire
    and the load becomes the head; it has not written its last EG, so its v0 read is live and
    no younger instruction writes v0 (scheduler specification, the v0 write rule) before the
    check ends. The wait points at an older instruction, never at a younger one or at an event
    that may have passed;
  - the LIQ entry is not freed while a check of its load is in progress (the LIQ frees an entry
    only after its completion, which follows every check of the load: assertion in
    ``pip_lsu_ldp``, no check of a load that has sent its last op), so the snapshot, span,
    pages and PC the check and the event read stay valid.

  Errors are rare; the beat stream's wait and the held completion cost throughput only on loads
  with errored beats.
- **Store check** (``pip_lsu_wr``): each write-table entry records, from the W beats of its
  burst or element write, whether a strobe was set and the page offset of the first strobed
  byte (the first strobed beat's offset plus the trailing-zero count of its WSTRB); all W beats
  precede the B response. An errored B response of an entry with a strobe reports ``{page of
  AWADDR, that offset}``; without a strobe it reports nothing.
- A read and a write event in the same cycle: the read is reported first, the write in the next
  cycle (one write event is held; a further write event while one is held is dropped: the
  control block logs only the first). ``o_buserr`` shows a write event two cycles after its B response on the port
  (the B port register, then the event register) and a read event as above. Read errors are reported after
  issue (after commit), never for a killed load.

Idle and reset
--------------

``o_idle`` (registered) is high when the tag table has no pending instruction, the LIQ is empty,
no read-table or write-table entry is valid, no element walk or element-store record is pending,
the three streams of the index reader are idle, and no translation is outstanding. Reset empties
every queue, table and pointer; nothing relies on initial values.

Corner cases
------------

- ``vl = 0`` or ``vs >= evl``: empty, resolves OK, no translation, no AXI access; the back end
  sends one completion token. ``vs >= vl`` after a partial issue: the fetched beats are drained
  and a completion token is sent.
- Fractional LMUL: handled by vl and EEW alone (the group is one register).
- Masked instruction whose faulting page holds no active element: resolves OK; that page is not
  accessed (its beats are zero for loads, its bursts skipped for stores).
- Flush while a load's reads return: its read-table entries drain silently.
- Fault-only-first: a trap element k > 0 trims (``RESOL_TRIM``, vl = k), k = 0 traps; with
  ``vs > 0`` and a fault at element vs, vl is trimmed to vs and nothing is written; a masked
  ``vle<eew>ff.v`` trims at its first active faulting element.
- Strided with stride 0: every element reads (or writes, in element order) the same address,
  once per element; a negative stride walks downwards; a stride that is not a multiple of EEW
  makes elements misaligned unless the base compensates (each element is checked by its own
  address); a stride whose elements cross many pages costs one translation per page change in
  each walk.
- Strided masked load with an inactive misaligned or faulting element: no trap, the element gets
  a zero slot and is not accessed.
- Strided loads read inactive elements of idempotent pages (run-ahead before v0 is final), never
  inactive elements of device pages; strided stores write active elements only.
- Indexed accesses: the same rules as strided accesses for misaligned, faulting, inactive and
  device elements. Indices of inactive elements are read (whole index EGs) and their addresses
  formed and translated; an inactive element never traps. Any index EEW with any data EEW: the
  reader reads only the index EGs of ``[vs, evl)`` (``vs`` > 0 starts in the middle of the index
  group; a fractional index EMUL is one register). Equal indices read the same address once per
  element. vl = 0 or ``vs >= vl``: no index is read.

Assertions
----------

AR/AW/W payload stable while valid and not ready; no burst or narrow transfer crosses 4 KiB
(the transfer's end is computed from AxLEN and AxSIZE); a narrow transfer has AxLEN = 0 and an
address aligned to AxSIZE; WLAST on the burst's last beat; R and B IDs name a valid entry; RLAST
on the burst's last beat; outstanding translations within ``XLATE_OUTSTANDING``; each element
walker has at most one translation request outstanding and takes a response only while it waits
for one; the translation tracker and the request register hold at most one live (not killed)
request per element walker, and requests loaded plus outstanding stay within
``XLATE_OUTSTANDING``; in each element address generator, the responses still to come (requests
taken by the port minus responses received, cleared by a kill of the walked entry) equal the
response it awaits, a drain has that response to come, a stop leads to a drain exactly when a
response is still to come, an idle or setting-up generator has no request or response to come,
and an element leaves E0 only with no translation of its page in flight; the check walk is busy
after its walk only while its generator drains a response still to come; read-table,
write-table and buffer occupancy within their sizes; VRF requests held until granted; issue
payload matches the LIQ entry at the issue pointer; an active element store is on an ok page;
the beat stream never releases more slots than the load's beats or elements; a load's last op
never fires while a bus-error check of it is in progress, and a check runs only for a load that
has not sent its last op (so its scoreboard entry is allocated); an element candidate of the
check lies in one beat and inside the body; result credits never underflow; every FIFO with
overflow/underflow checks. LIQ and tag table: a done entry is committed and a commit matches at
most one uncommitted entry (commit and kill by tag never reach an entry that outlives its
instruction); a load's ordering end comes only once it is memory done or done; a load's ordering
end finds its pending-load bit and a store's completion its pending-store bit; a dispatch is not
of a pending tag nor of the tag of a LIQ entry whose ordering end or completion is still to
come. Index reader: a stream started
only while idle; at most one stream loads the port request per cycle; the check stream reads a
word only with a positive query answer; credits within ``IXQ_DEPTH`` per stream; request (word
and ``sb_id``) stable until granted; an index taken only while shown; every index EG arrives
with a read in flight; a generator takes indices only in indexed mode. Front end: the one-hot
copies of the resolution index equal the pointer (the ordering row's select equals the checked
index); the pointer's rewind from the kill vector equals the comparison with the new tail; the
span step takes only an allocated entry that is not yet spanned; a check walk whose entry was
killed in its start cycle is stopped before its generator shows an element or raises a
translation request. Element store path: a record without a transfer that ends a store is pushed
in the cycle its walk ends; a walk ends only with or after the record that ends its store, and no
record of the walk follows that record; a group or a piece of an active segment makes exactly
``blen + 1`` W beats; the LIQ's walk-done mark never names the store that the walk holds, and
the LIQ snapshot of that store does not change while the walk holds it (its entry is not
released).

Segment accesses
----------------

Segment loads and stores (RISC-V "V" Vector Extension 1.0, section 7.8). Their decode and
legality are the decoder's (see :doc:`dec`, rule 8, classes SEGMENT, SEG_STRIDED and
SEG_INDEXED), their reference-model behaviour the model's (:doc:`model`). Built: unit-stride
segment loads and stores and fault-only-first segment loads (``vlseg<nf>e<eew>.v``,
``vsseg<nf>e<eew>.v``, ``vlseg<nf>e<eew>ff.v``, class SEGMENT, span accesses), and strided and
indexed segments (``vlsseg``, ``vssseg``, ``vluxseg``, ``vloxseg``, ``vsuxseg``, ``vsoxseg``,
classes SEG_STRIDED and SEG_INDEXED, element accesses; see "Strided and indexed segments"
below).

Semantics (as the model executes them). An access with NF = nf + 1 fields of EEW bytes moves,
for each segment (element) i of ``[vstart, vl)`` that is active, field f at the segment's address
plus ``f * EEW``, to or from element i of field group f, the register group ``vd + f * EMUL``
(one register per field for a fractional EMUL). The segment's address is ``base + i * NF * EEW``
(unit-stride), ``base + i * stride`` (strided) or ``base + index[i]`` (indexed). vstart, the trap
element and a trimmed vl count segments: a fault in any field of segment k traps at k; segments
``[vstart, k)`` are written in all their fields; nothing of segment k or later changes (no field
of the faulting segment is accessed); fault-only-first trims vl to k > 0 whole segments. Mask,
tail and prestart policies apply per field group, exactly as for a one-field access of that
group. ``tval`` is the address of the first faulting field of segment k.

Unit-stride segments are span accesses. The LIQ snapshot holds ``nf`` (0 for every one-field
access, whole-register accesses included, whose nf field counts registers), and the span is
``ofs_s = (vs * NF) << e`` to ``ofs_e = ((evl * NF) << e) - 1`` of the memory image (``x *
NF`` is a shift-and-add of at most four terms, ``nf_mul`` of ``pip_lsu_pkg``, no multiplier).
``evl * NF * EEW`` is at most 8 registers (``8 * VLEN / 8`` bytes, 512 at Edge-DSP), so the span
touches at most two pages, as every other span access: the span step, the page walk, the
ordering ranges, the run-ahead reads, the read table, the read data buffer, the load beat
stream and aligner, the store aligner and the bursts (``pip_lsu_wr`` scales the body bytes by
NF likewise) treat it unchanged, and the memory port runs at the unit-stride rate.

- **Resolution.** The fault range counts segments. With ``q = (4096 - s_lo) >> e`` (fields left
  on page 0), the first segment with a field on page 1 is ``vs + floor(q / NF)`` and the first
  segment with no field on page 0 is ``vs + ceil(q / NF)``. Page 0 faults: ``[vs, ceil)`` when
  page 1 is ok, else ``[vs, evl)``; page 0 ok and page 1 faults: ``[floor, evl)``; misaligned
  (base not a multiple of EEW): ``[vs, evl)``. ``floor(q / NF)`` is a shift for NF = 1, 2, 4, 8
  and a multiplication by a constant reciprocal for NF = 3, 5, 6, 7 (``nf_div``: ``q * 2731 >>
  13``, ``q * 3277 >> 14``, ``(q >> 1) * 2731 >> 13``, ``q * 2341 >> 14``, exact for q below
  4104), no divider; ``ceil`` adds one when ``floor * NF != q``. ``pip_lsu_pgb`` forms q, the
  quotient and the two sums in three registered steps at the resolution pointer before the
  resolution step of an access that touches two pages and has a page fault (three cycles more
  for such an instruction; with NF = 1 both are ``ib``). The cause of a trap at the segment that
  straddles the page boundary is page 0's when page 0 faults, else page 1's. ``tval = base + ((k
  * NF) << e)``, except for the straddling segment trapping on page 1, whose first faulting
  field starts the page: ``tval`` is the page boundary. The masked scan and fault-only-first
  trimming work on segment indices unchanged.
- **Load deinterleave** (``pip_lsu_sdi``, behind the aligned-EG queue of ``pip_lsu_lda``). The
  aligned EG stream of the image is cut into *blocks* of NF consecutive image EGs (NF * DB
  bytes): block j holds exactly the segments of EG j of every field group (``DB / EEW``
  segments), for every EMUL. The fetched span starts inside block ``j0 = (vs << e) >> log2 DB``
  at position ``p0 = (ofs_s >> log2 DB) - j0 * NF`` (0 .. NF - 1) and ends inside block ``j1 =
  ((evl << e) - 1) >> log2 DB``; bytes of the first block before ``ofs_s`` and of the last one
  after ``ofs_e`` belong to prestart and tail segments, which the merge does not take from the
  block. ``pip_lsu_lda`` tags each aligned EG with its block position (p0 for the load's first
  EG, then counting) and a block-end flag (position NF - 1, or the load's last EG). Two block
  buffers alternate: one fills (one EG per cycle), the other emits its NF fields, field 0
  first, one EG per cycle, in the block layout below. A block's first field leaves in the cycle
  after its last EG arrived; one EG leaves per cycle while beats arrive at one per cycle. EGs of
  one-field loads pass through while no block is held, so load order is kept.
- **Block storage.** Field 0 of a block has an element in the block's last image EG when
  ``NF * EEW <= DB`` (its last segment starts at byte ``DB * NF - NF * EEW``), so a whole block
  (NF EGs, 8 at NF = 8) is held before its first field leaves, and a block of one-EG-per-cycle
  input arrives while the previous one is emitted: two buffers of ``8 * DB`` bytes are the
  storage that keeps the unit-stride rate. A single buffer reused in place would need the
  freed bytes of each emitted field (spread over every image EG) to take the next block's image
  EGs, a layout that changes from block to block (powers of the block's transposition), so it is
  not built. What is sized is the logic around the storage: in the earlier design each buffer
  byte had a 4-input shift by EEW and a write-position multiplexer, and field 0 a 28-input
  selection; in the layout below every stored byte has one data source and a write enable, and
  the only wide multiplexers are one row read, one rotation and one fixed selection per EG.
- **Block layout** (``pip_lsu_pkg``, ``seg_rot``, ``seg_rows``, ``seg_pi_src``). A block is ``NF *
  M`` slots of EEW bytes (``M = DB >> e``); slot s is field ``s mod NF`` of segment ``s / NF``.
  With ``g = gcd(NF, M)`` and ``L = NF * M / g``, slot s is stored in row ``s mod NF`` (its field)
  at slot ``(s + floor(s / L)) mod M`` of the row. L is a multiple of M, so image EG p is rotated
  up by ``floor(p * g / NF)`` slots as a whole, and every slot goes to the row of its field: each
  row byte has one source (the rotated EG's byte at its place) and a write enable (its field
  equals the row). The field of image byte x of EG p is ``((p * M) mod NF + (x >> e) mod NF)``
  reduced once modulo NF (a compare and subtract; both terms from constant tables). Within a row,
  field f's element m sits at slot ``(pi(m) + f) mod M`` with ``pi(m) = (m * NF + floor(m * g /
  M)) mod M``, a permutation: field f is row f rotated down by ``f * EEW`` bytes and gathered by
  pi, a fixed byte selection per (NF, EEW) (28 pairs). Every image EG's slots land in distinct
  slots of the rows, and every field's elements in distinct slots of its row, for every NF of 2 to
  8 and EEW of 1 to 8 bytes at DB = 16 and 32 (checked exhaustively when the layout was chosen,
  and by simulating this deinterleaver and interleaver against the earlier shift-based ones at
  both configurations, with random fields, EEW, block counts and backpressure: equal outputs).
  The tables are built at elaboration by constant functions (``seg_cp_table``,
  ``seg_rot_table``, ``seg_xm_table``) and indexed by the block position, nf and EEW.
- **Load EG order** (``pip_lsu_ld``). The EG stepper steps j = j0 .. j1 and, inside each j, the
  fields f = 0 .. nf: the op of (j, f) writes word ``vd * EGS_PER_REG + f * G + j`` with ``G =
  max(1, EMUL) * EGS_PER_REG`` words per field group. Per-byte body, tail, mask, ``lane_we`` and
  ``needs_old`` are those of the one-field case for EG j (element indices of a field are segment
  indices). A load makes ``NF * (j1 - j0 + 1)`` ops in the order (j, f); the ops of EGs past the
  EG of element vl - 1 of the issued vl are drain-only, as for one-field loads.
- **Store interleave** (``pip_lsu_sil``, between the store data queue and the span store
  aligner). The data reads step (j, f) as the load's ops do, for the body EGs of the issued vl,
  with word ``vd * EGS_PER_REG + f * G + j``. Each data EG gets its byte strobes as for a
  one-field store (body byte of an active element, v0 read after the hazard check) before it is
  interleaved, so the strobes follow the data and no table of segment boundaries is needed. Two
  block buffers of ``8 * DB`` bytes and strobes alternate, in the block layout above: the
  filling one takes field EG f gathered by the inverse of pi (a fixed selection per (NF, EEW)),
  rotated up by ``f * EEW`` bytes, into row f (a whole row). The emitting one gives its image EGs
  from position ``pstart`` (p0 of the body in the first block, else 0) to ``pend`` (the position
  of the body's last image EG in the last block, else NF - 1), one per cycle: per byte the row
  of the field that the rotated byte holds (``seg_rows``, the same function as the load's), then
  a rotation down by ``seg_rot(p)`` bytes, into an output register (the row read, the rotation and
  the store aligner behind it do not fit one cycle), with the first and last flags of the
  store's image stream; the span store aligner, the W queue and the bursts then treat them as a
  one-field store's EGs. A block's first image EG is shown two cycles after its last field
  arrived; one per cycle after that. A one-field store's data EG waits until the interleaver
  holds no block and its output register is empty.
- **Bus errors of segment loads** (``pip_lsu_lerr``): the check counts fields (``vs`` and
  ``vl`` scaled by NF): field t of the body is bytes ``[t << e, (t + 1) << e)`` from ``s_lo``, and
  its mask bit is that of its segment ``vs + floor(t / NF)``, as the rule for element accesses
  (the first active errored element) applies per segment: every field of an active segment is
  active, no field of an inactive one. The check forms the segment and the field of the
  errored beat's first body field once (``q = nf_div(t, nf)``, one cycle; segment ``vs + q``
  and field ``t - q * NF`` by ``nf_mul``, one cycle; t is below ``8 * VLEN / 8``, inside
  ``nf_div``'s exact range) and counts both while it scans the beat's fields one per cycle. In
  unit-stride segment order (segment, then field) is address order, and beats are checked in
  address order, so the first active field found in the first errored beat that has one is the
  model's first errored element; a load whose errored beats hold only fields of inactive
  segments reports nothing. A check takes at most ``DB + 4`` cycles after v0 is final.
- **Scoreboard and chaining** (scheduler specification, "Segment accesses"). The entry of a
  segment access holds one contiguous range over all field groups (``NF * max(1, EMUL)``
  registers, at most 8): ``lo = vd * EGS``, ``hi = lo + nf * G + off(vl - 1)``. Its writes (loads)
  or store-data reads (stores) come in (j, f) order, which is the order of the word address
  rotated right by log2 of the field-group size (the scheduler's *order key*): the entry's write
  and ``ROLE_VS3`` pointers count in keys, so after the access's write (read) of EG j of field f
  every word before it in (j, f) order is done and no later one. Hence a consumer of EG j of any
  field group chains in the cycle after the segment access's write of that word, exactly as for
  a one-field access, and a younger writer of the word waits (WAW, WAR) for that word only.

**Strided and indexed segments** (``vlsseg<nf>e<eew>.v``, ``vssseg<nf>e<eew>.v``,
``vluxseg<nf>ei<ix>.v``, ``vloxseg<nf>ei<ix>.v``, ``vsuxseg<nf>ei<ix>.v``,
``vsoxseg<nf>ei<ix>.v``; classes SEG_STRIDED and SEG_INDEXED) are element accesses whose
element is a whole segment of ``S = NF << e`` bytes (2 to 64). The snapshot holds ``nf``, and
``ofs_s``/``ofs_e`` are those of a unit-stride segment access (the *segment image*: segment i
at image bytes ``[i * S, (i + 1) * S)``), which the back end uses; the span step's address fields
have no meaning, as for every element access.

- **Pieces** (``pip_lsu_eag``, start with ``nf``). The generator steps segments: segment i is at
  ``a(i) = base + i * stride`` (strided: Horner's scheme for ``f > 0`` as for one-field walks,
  then one add of ``stride`` per segment) or ``base + zext(x(i))`` (indexed: one index per
  segment, taken when E0 moves to the next segment). A segment is cut into *pieces* at the
  aligned 16-beat block boundaries (``BLK`` bytes, a divisor of 4 KiB, so also at page
  boundaries): since ``S <= 64 < BLK`` a segment has one or two pieces. E0 holds one piece
  (segment i, address ``va``, bytes ``nb`` up to the end of the segment or of the block); the
  translation cache is consulted for the piece's page, so a segment that straddles a page is
  translated on both pages (two cache fills, one per page, in both passes of the walk). Each
  piece is one output: element index i, ``va``, ``pa``, page fields, ``blen`` = beats of the
  piece minus one (``((va mod DB) + nb - 1) >> log2 DB``, at most 4 at Sensor-Hub and 2 at
  Edge-DSP), ``cnt = 1``, ``grp = 0``, ``sfirst`` (first piece of the segment) and ``last`` (last
  piece of the walk's last segment). A segment whose address is not a multiple of EEW is
  *misaligned* (all its fields are): it is one output covering the whole segment, not
  translated. No segment walk is dense. One piece per cycle while the cache hits.
- **Check walk and traps.** The check walk (``pip_lsu_chk``) takes pieces as elements: its
  first faulting piece gives the trap segment ``k`` (its element index), the cause (misaligned,
  else the fault of the piece's page) and ``tval = va`` of that piece. That is the address of
  the first faulting field of segment k: the segment's address when it is misaligned or its
  first piece faults, else the page boundary, where the first field on the faulting page starts
  (a field is EEW-aligned and never crosses a page). Masked pass 2, the resolved vl,
  fault-only-first rules and vstart all count segments unchanged. So segment k and every later
  segment are not accessed at all, and ``[vs, k)`` are accessed in all their fields.
- **Device pages and ordering** apply per piece with the segment's index: a piece on a device
  page waits for commit and is read only below the resolved vl and, for a masked load, when its
  segment's v0 bit is set; a segment that straddles an idempotent and a device page reads its
  idempotent piece at once. The ordering range of a segment access is *everything*, as for
  every element access, and the scoreboard ranges are those of unit-stride segments.
- **Transfers.** A piece is one AXI transfer sequence of its ``blen + 1`` beats: one INCR burst
  at the piece's first beat (the beat-aligned physical address), AxSIZE = log2 DB, never across
  a block, hence never across 4 KiB. So a segment inside one aligned beat is one single-beat
  transfer, and a segment crossing beat boundaries one transfer per beat (two bursts when it
  crosses a block). Reads take only the segment's bytes from the beats; writes strobe only them
  (WSTRB). Full-width beats read bytes beside the segment: harmless on idempotent pages; on a
  device page such a read touches bytes the instruction does not name (see "Not built yet").
- **Load access walk and slots** (``pip_lsu_ar``). A piece to be read loads one AR (the burst
  above) and reserves ``blen + 1`` slots; a piece not to be read (misaligned, not ok, device
  piece at or past the resolved vl or inactive) reserves ``blen + 1`` zero slots. Every slot of a
  piece records the offset ``va mod DB`` (only the first slot of a segment uses it); zero slots
  are reserved one per cycle (a zero slot is reserved alone), reads in one cycle. The read
  table records the burst like a group burst of a dense load (first beat address), so an
  errored beat carries its own beat address.
- **Load beat stream and aligner** (``pip_lsu_lda``, its field stepper ``pip_lsu_lsf``). The
  stream releases the slots of the load one per cycle. The aligner counts fields of the segment
  image: the fields of segment i are image elements ``[i * NF, (i + 1) * NF)``. At the first slot of a segment it takes the slot's
  offset ``p``; later slots of the segment start at offset 0. A slot carries ``c = min(rem,
  (DB - p) >> e)`` fields (``rem``: fields of the segment not yet placed), which the single-element
  path of the aligner places: rotation of the beat from ``p`` to the image offset ``(t << e) mod
  DB`` of its first field t, ``c << e`` bytes, bytes past the EG's end starting the next image
  EG. Since the slot count of a segment depends on its offset, which is read with the slot's data,
  the aligner (not the stream) decides where a load ends: the stream releases the next slot only
  when the aligner's slot does not end the load, so one cycle passes between a strided or
  indexed segment load and the next load. The image EGs (``ofs_s >> log2 DB`` to ``ofs_e >> log2
  DB``) are tagged with block positions exactly as for unit-stride segments and the
  deinterleaver (``pip_lsu_sdi``) and the EG stepper (``pip_lsu_ld``, ops in (j, f) order) treat
  them unchanged.
- **Bus errors of loads.** An errored slot of a segment in the body offers one candidate to
  ``pip_lsu_lerr``: the segment index and the physical address of its first field in the beat
  (the beat address plus ``p``). The check takes it as an element read of that segment (mask bit
  of the segment, no field scan). Slots are released in segment order and the beats of a
  segment in field order, so this is the model's first active errored field.
- **Store data and interleave** (``pip_lsu_st``, ``pip_lsu_sil``). The data reads step (j, f) as
  for unit-stride segment stores, and the interleaver turns them into the image EGs of the body
  (strobes are not used: the splitter forms its own). For an element segment store these image
  EGs take the place of the data-queue head for the element splitter. The data EG of a
  one-field element store waits until the interleaver is empty, so its W beats follow those of
  an older segment store in the W queue.
- **Store splitter** (``pip_lsu_ste``). Per piece of an active segment (``vm`` or its v0 bit)
  the splitter makes one W beat per beat of the piece, one per cycle: the beat's bytes are image
  bytes ``[x, x + nbb)`` (``x`` the image offset of the next byte of the segment, ``nbb =
  min(DB - p, bytes left)``, ``p`` = ``va mod DB`` for the piece's first beat, else 0), taken from
  the pair {head image EG, previous image EG} and rotated to lane offset ``p``; WSTRB = those
  ``nbb`` bytes. When they end past the head image EG, the head is first popped into the
  previous-EG register (one cycle without a beat), as for a group of a dense store. The piece
  makes one element record: a group record (burst of ``blen + 1`` beats at the piece's
  beat-aligned physical address), so ``pip_lsu_wr`` issues it as a group burst and its
  bus-error address is the first strobed byte, the first field of the piece. A piece of an
  inactive segment makes no beat and an inactive record (no transfer), pushed with its last
  beat ("End of an element store" of the store back end); its image bytes are consumed all the
  same. An active piece is never on a page that is not ok (check walk).

The same element-grouping rule ("elements of one beat in one transfer") is not applied to
sparse one-field accesses (see "Not built yet").

Benchmarks the design is to meet at Edge-DSP with a fixed 40-cycle memory: ``vlseg4e32.v`` at
LMUL 1 keeps the R channel busy at least 85% of cycles in steady state, and ``vsseg2e32.v`` at
LMUL 2 reaches at least 75% of the write port bound (requirements, throughput targets of the
next release). The built path gives unit-stride segments the unit-stride beat rate: the block
buffers add one cycle of latency per block for loads and two for stores, and no bubble in
steady state; the store rate also needs a store completion queue as deep as the scoreboard
(see "Completion" of the store path).

Not built yet
-------------

- Index readiness in the IB: an indexed access's check walk waits until every older instruction
  has left the IB (the IB condition of "Index reader"), not only the older writers of its index
  group; a scan of the older IB entries for writers of the group is not built.
- Unordered indexed accesses run in element order like ordered ones (no reordering of elements
  by page).
- Coalescing of sparse element accesses: strided accesses outside the dense class (stride 0,
  negative, not a power of two, above DB bytes) and indexed accesses move one element per narrow
  single-beat transfer, also where adjacent elements share a beat (the architecture's rule,
  section "Vector LSU", is met for the dense class only).
- Strided and indexed segment reads are full-width beats, also on device pages, where they read
  the bytes of the beat beside the segment (as span loads of device pages read whole beats).
  A narrow transfer covering exactly a power-of-two segment, or a field burst, would avoid it.
- Masked span loads of device pages read the inactive elements of the beats they fetch (whole
  beats), and a partial span load whose page 0 faults still reads its ok device page 1 after
  commit (elements at or past the trap element): span accesses do not consult v0 or the trap
  element before their AR.
