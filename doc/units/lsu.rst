Vector load-store unit (pip_lsu)
================================

``pip_lsu`` executes every vector memory instruction. Its front end walks memory instructions
in program order ahead of commit: it computes each instruction's byte span, checks element
alignment, translates the pages through the host MMU, resolves the instruction (OK or a precise
trap) and, for idempotent pages of loads, issues AXI4 reads before commit (run-ahead) into the
read table and the read data buffer. Its back end executes committed instructions issued by the
scheduler: loads drain the read data buffer in order through the load aligner into the LSU result
queue of the writeback; stores read their data from the VRF, align it and write it through AW/W,
and complete when all write responses are back. Loads and stores have separate back-end paths
and run concurrently. The LSU also answers the scalar memory ordering handshake.

This release step executes unit-stride (``vle8/16/32/64.v``, ``vse8/16/32/64.v``), mask
(``vlm.v``, ``vsm.v``) and whole-register (``vl<n>re<eew>.v``, ``vs<n>r.v``) accesses, masked and
unmasked, with any vstart and both policies. The structure is the final one; see "Not built yet"
for strided, indexed and fault-only-first accesses.

Source files (``rtl/lsu/lsu.f``, compile order):

================== =========================================================================
module             function
================== =========================================================================
pip_lsu_pkg        LSU-internal constants and types (``rtl/pkg/pip_lsu_pkg.sv``)
pip_lsu_liq        LSU instruction queue (LIQ): per-instruction state, commit, kill, issue
                   matching, ordering matrix, outstanding-burst counters, retirement
pip_lsu_fe         front end: accept, span computation, resolution (with v0 scan)
pip_lsu_xlate      translation requests and in-order response tracking
pip_lsu_ar         run-ahead read burst generator (AR channel)
pip_lsu_rt         read table: one entry per ARID, R channel, read data buffer writes
pip_lsu_rdb        read data buffer: slot reservation, valid bits, RAM (pip_ram_1r1w)
pip_lsu_ld         load back end: beat stream, load aligner, EG stepper, merge
pip_lsu_st         store back end: EG stepper, store data reads, store aligner
pip_lsu_wr         store bursts: AW, W, write table, B channel
pip_lsu_ord        scalar ordering handshake and the tag table of memory instructions
pip_lsu            top: the above, result-port arbitration, bus-error event, idle
================== =========================================================================

Conventions
-----------

- Clock ``i_clk``; ``i_rst_n`` synchronous, active low. "Cycle t" is the clock period that ends
  with rising edge t; a register loaded at the end of t shows its value in t+1.
- ``DB`` = ``DLEN_BYTES`` (32 at Edge-DSP, 16 at Sensor-Hub). The LSU requires
  ``AXI_DATA_W == DLEN`` (checked at elaboration): one AXI beat is one element group (EG).
- ``EEW`` is the instruction's element width (``dec.eew_vd``, log2 bytes ``e``); ``evl`` is
  ``dec.evl`` (vl, or the evl of a mask or whole-register access); ``vs`` is vstart.
- Image byte b of an instruction is the byte at virtual address ``base + b`` (``base`` =
  ``opa``); EG j of the register group holds image bytes ``[j*DB, (j+1)*DB)``.
- ``LIQ_DEPTH`` = ``IB_DEPTH`` (16 / 8). Tags are compared by age as described in "Tags".

Ports
-----

Arrays are unpacked. Types are those of ``pip_pkg``.

===================== ===== ==================== =============================================
port                  dir   type                 meaning
===================== ===== ==================== =============================================
*Front end (from pip_hif)*
i_mfe_valid           in    logic                a decoded memory IB entry is offered, in order
i_mfe_tag             in    pip_tag_t            its tag
i_mfe_ent             in    pip_ibent_t          snapshot and decoded fields
o_mfe_ready           out   logic                accepted (registered: LIQ not full)
o_mres_valid          out   logic                one resolution (registered), in program order
o_mres                out   pip_resol_t          tag, kind, cause, tval, elem
i_commit_valid        in    logic                an instruction was committed
i_commit_tag          in    pip_tag_t            its tag
i_kill_valid          in    logic                kill i_kill_tag and every younger instruction
i_kill_tag            in    pip_tag_t            oldest killed tag
i_dmem_valid          in    logic                *added*: the host's dispatch handshake of a
                                                 vector memory instruction (LOAD-FP/STORE-FP
                                                 with vector width, legal or not), same cycle
i_dmem_tag            in    pip_tag_t            *added*: its tag
i_dmem_store          in    logic                *added*: it is a STORE-FP
i_disp_tag            in    pip_tag_t            *added*: pip_hif's ``o_disp_tag`` (next tag)
i_ib_wait             in    logic                *added*: pip_hif's ``o_ib_wait``
i_sb_empty            in    logic                *added*: pip_sched's ``o_sb_empty``
*Issue (from pip_sched)*
i_iss_valid           in    logic                a committed memory instruction is issued
o_iss_ready           out   logic                accepted (registered queue state)
i_iss                 in    pip_iss_t            payload (sb_id, vl, vstart, vm, vma, vta, vd)
*Hazard checks*
o_hz_req[2]           out   pip_hz_req_t         [0] load EG write (HZ_LSU_LD), [1] store data
                                                 read (HZ_LSU_ST); registered
i_hz_ok[2]            in    logic                the request may proceed (same cycle)
*VRF reads*
o_rreq[3]             out   pip_vrf_rreq_t       [0] store data (RQ_LSU_ST), [1] old
                                                 destination (RQ_LSU_LD), [2] index
                                                 (RQ_LSU_IX, idle in this release)
i_rgnt[3]             in    logic                grant (same cycle)
i_rrsp[3]             in    pip_vrf_rrsp_t       data, VRF_RD_LAT cycles after the grant
i_v0                  in    logic [VLEN-1:0]     flop copy of v0
*Results (to pip_wb, source UNIT_LSU)*
o_res                 out   pip_res_t            token (registered), no ready
i_res_credit          in    logic                one credit returned
i_sb_head             in    pip_sbid_t           oldest scoreboard entry (unused; age order
                                                 comes from the LIQ)
*Translation port*
o_xreq_valid          out   logic                request (registered, held until ready)
i_xreq_ready          in    logic                the MMU accepts
o_xreq_vpn            out   logic [VPN_W-1:0]    virtual page number
o_xreq_store          out   logic                store access
o_xreq_priv           out   logic [1:0]          effective privilege
i_xrsp_valid          in    logic                response, in request order, never stalled
i_xrsp_ppn            in    logic [PPN_W-1:0]    physical page number
i_xrsp_page_fault     in    logic                page fault
i_xrsp_access_fault   in    logic                access fault
i_xrsp_idempotent     in    logic                0: device page
i_xrsp_cacheable      in    logic                AxCACHE selection
*Ordering handshake*
i_ord_valid           in    logic                a scalar access asks to proceed
i_ord_store           in    logic                1: store or AMO
i_ord_tag             in    pip_tag_t            youngest vector instruction before it
o_ord_ready           out   logic                it may proceed
*AXI4 master*
o_axi_aw*, i_axi_awready   AW: id, addr, len, size, burst, lock, cache, prot, qos
o_axi_w*, i_axi_wready     W: data, strb, last
i_axi_b*, o_axi_bready     B: id, resp (``o_axi_bready`` = 1)
o_axi_ar*, i_axi_arready   AR: id, addr, len, size, burst, lock, cache, prot, qos
i_axi_r*, o_axi_rready     R: id, data, resp, last (``o_axi_rready`` = 1)
*Status and DFT*
o_buserr              out   pip_buserr_t         bus-error event (registered)
o_idle                out   logic                nothing in the LSU (registered)
i_scan_en             in    logic                *added*: scan shift (RAM wrapper)
i_mbist_en            in    logic                *added*: MBIST owns the read data buffer RAM
i_mbist_we            in    logic                *added*: MBIST write
i_mbist_addr          in    logic [7:0]          *added*: MBIST row (slot)
i_mbist_wdata         in    logic [AXI_DATA_W-1:0] *added*: MBIST write data
o_mbist_rdata         out   logic [AXI_DATA_W-1:0] *added*: MBIST read data
===================== ===== ==================== =============================================

AXI widths: ``o_axi_awid``/``o_axi_arid``/``i_axi_bid``/``i_axi_rid`` ``AXI_ID_W``;
addresses ``AXI_ADDR_W``; data ``AXI_DATA_W``; strobes ``AXI_STRB_W``.

Tags
----

Tags are IB tags (index plus wrap bit, ``2*IB_DEPTH`` values). The LSU keeps ``Cn``, the next tag
to commit: 0 after reset, ``i_commit_tag + 1`` after each commit. Every uncommitted in-flight
instruction has ``(tag - Cn) mod 2*IB_DEPTH < IB_DEPTH``.

- **Kill.** ``i_kill_valid`` with ``K`` kills every *uncommitted* instruction x with
  ``(x - Cn) mod 2N >= (K - Cn) mod 2N`` (``N`` = ``IB_DEPTH``; ``Cn`` after a commit of the same
  cycle). It applies to the LIQ, an entry offered on ``i_mfe`` in the same cycle, and the tag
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
instruction. Killed entries (always a suffix of uncommitted entries) are removed in the kill
cycle: the tail moves back to the oldest killed entry. ``o_mfe_ready`` = LIQ not full
(registered). Each entry holds the snapshot fields (tag, base, vstart, evl, EEW, vm, store, mask
access, privilege), the span (below), both page translations, status bits (spanned, translated,
ordered, resolved, committed, issued, AR walk done, memory done, done), a count of its
outstanding AXI bursts, and one row of the ordering matrix.

Pointers walk the LIQ in order: span, translation request, resolution, AR (loads only) and issue.
A pointer left on a killed entry moves to the new tail. The head entry is freed when its back
end is done and its AR walk has passed it (a load with no accessed page can finish before the
walk reaches it).

Issue: ``o_iss_ready`` is high while the six back-end queues (two load, four store, 4 entries
each) all have room; it does not depend on ``i_iss_valid`` or the payload. The issued
instruction is the LIQ entry at the issue pointer (assertion: same tag, committed).

Front end
---------

**Accept (cycle t).** The entry is written into the LIQ with ``ofs_s = vs << e`` and
``ofs_e = (evl << e) - 1`` and ``empty = (vs >= evl)``. The front end expects legal LSU entries
only (assertion).

**Span (one instruction per cycle, t+1 at the earliest).** ``s = base + ofs_s``,
``e = base + ofs_e`` (two 64-bit adders). Stored: ``vpn0 = s >> 12``, ``s_lo = s[11:0]``,
``e_rel = {s[12] != e[12], e[11:0]}`` (offset of the last byte from page 0), ``two_pages``
(``e_rel[12]``), ``misal = base[e-1:0] != 0``, ``o = base mod DB``, and the load beat-stream
parameters (see "Load back end"). A span never exceeds 4 KiB (at most 8 registers of VLEN
bits), so an instruction touches at most two pages.

**Translation.** An entry that is not empty and not misaligned sends one request (page 0:
``vpn0``) or two (page 1: ``vpn0 + 1``), with ``store`` and ``priv``. Requests leave in order
from a registered request port held until ``i_xreq_ready``; at most ``XLATE_OUTSTANDING``
accepted requests are without response (a counter; a request is not made when the count is at
the limit). A tracker of ``XLATE_OUTSTANDING`` entries (LIQ index, page, killed) maps each
in-order response to its entry; responses of killed entries are dropped. A page is *ok* when
translated with neither fault.

**Resolution (in order, one per cycle).** When the entry at the resolution pointer is spanned
and translated, the LSU writes its ordering-matrix row and sets *ordered* (this enables its AR
walk), then decides the fault range ``[flo, fhi)`` of element indices:

- empty: no range (OK);
- misaligned: ``[vs, evl)``, cause 4 (load) / 6 (store);
- page 0 faults: ``[vs, two_pages && page 1 ok ? ib : evl)``; page 0 ok and page 1 faults:
  ``[ib, evl)``, where ``ib = vs + ((4096 - s_lo) >> e)`` is the first element on page 1; cause
  13/15 for a page fault, 5/7 for an access fault (of the page holding the trap element).

Unmasked (``vm = 1``): trap at ``k = flo``. Masked with a non-empty range: the trap element is
the first active element ``k`` in the range, which needs the final v0: the resolution waits
until every older instruction has retired (``Cn`` equals the entry's tag, ``i_ib_wait`` and
``i_sb_empty`` are high, in two consecutive cycles), then scans ``i_v0`` (range mask in one
cycle, trailing-zero count in the next). No active element in the range: OK.
``tval = base + (k << e)`` (one more cycle).
``o_mres`` is registered; the resolution of an unmasked instruction is shown 3 cycles after its
last translation response (2 cycles after span for an instruction without translation) when no
older resolution is pending. A killed entry's resolution is not shown after the kill cycle.

Run-ahead reads (AR)
--------------------

The AR generator walks load entries in order (stores and loads without an ok page are passed in
one cycle each). For the current load it walks the beats of the fetched span ``[s_lo, e_rel]``
in bursts: a burst runs from the current beat to the last beat of the span or of the aligned
16-beat block (``16*DB`` bytes, a divisor of 4 KiB), whichever is first, so no burst crosses
4 KiB. Beats of a page that is not ok are skipped (no AR). A burst is loaded into the AR register
when:

- the entry is *ordered* and no older overlapping store has outstanding writes (ordering matrix);
- its page is idempotent, or the entry is committed (device pages wait for commit; since the
  walk is in order, younger loads wait behind a device load);
- a read-table entry is free and the read data buffer has ``len + 1`` free slots.

Loading reserves both (the read-table entry becomes valid, the buffer tail advances) and
increments the entry's outstanding count. ``o_axi_ar*`` come from the AR register and stay stable
until ``i_axi_arready``: ARID = read-table index, ARLEN = beats - 1, ARSIZE = log2(DB), ARBURST =
INCR, ARCACHE = 1111 (cacheable), 0011 (idempotent, not cacheable) or 0000 (device), ARPROT =
{0, 1, priv != U}, ARLOCK = 0, ARQOS = 0. One AR per cycle.

Read table and read data buffer
-------------------------------

- Read table: ``RT_ENTRIES`` entries (ARID = index): valid, killed, LIQ index, first buffer slot,
  beat count. R beats (``o_axi_rready`` = 1) of entry i are written to slot
  ``first + count``; RLAST frees the entry and decrements the LIQ entry's outstanding count
  (unless killed). When the count reaches zero and the AR walk is done, the load is *memory
  done*.
- Kill: entries of killed instructions are marked killed; their beats are not written and the
  entry is freed by its RLAST. The buffer tail moves back to the slot reserved first by the
  oldest killed load, so killed slots are free at once.
- Read data buffer: ``RDB_BEATS`` slots in a ``pip_ram_1r1w`` (``AXI_DATA_W`` bits), a valid bit
  and the 2-bit response per slot in flops. Slots are reserved in AR order (valid bits of
  reserved slots are cleared at reservation), written in any order, released in order at the head
  (read data one cycle after the release). Since AR order is the program order of loads, the head
  slot always belongs to the oldest unfinished load.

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
  ``o_rreq[1]`` (role ``ROLE_VS3``, held until granted; data 2 cycles after the grant into a
  4-entry queue). EGs past ``jb1`` (a partial instruction) are drain-only ops. An instruction
  with no fetched EG has a single completion op.
- **Merge** (fires when its inputs are at the queue heads and, for a token, a result credit is
  available): per byte, active = body and (vm or v0 bit of the element); ``be_new`` = active;
  ``be_one`` = (body, inactive, vma) or (tail and (vta or a mask load that is not partial));
  ``data`` = aligned EG
  (zero for errored beats). The v0 bits are read here, after the hazard check passed, so they
  are final. The token (``o_res``, registered) goes out in the next cycle. The last op carries
  ``last``; a drain-only last op becomes a completion token (no lane). One token per cycle.
  Prestart bytes and undisturbed bytes come from the old destination; a lane without a written
  byte is not enabled.

Latency: an EG whose beat is in the buffer at the head: release (t), aligner (t+1), aligned
queue (t+2) and merge in t+2 if its op is there, ``o_res`` in t+3. The stepper runs ahead, so in
steady state one EG per cycle reaches ``o_res``.

Store back end
--------------

Issued stores enter four queues (data reads, aligner, bursts, completion).

- **Data reads** (1 EG per cycle): for EGs ``jb0 .. jb1`` of the body ``[vs, vl)`` of the issued
  vl: hazard check on ``o_hz_req[1]`` (``rd_valid[ROLE_VS3]``, word ``vd * EGS_PER_REG + j``),
  then a read on ``o_rreq[0]`` (``RQ_LSU_ST``, ``ROLE_VS3``), held until granted; data 2 cycles
  after the grant. A data-queue slot is reserved at the request.
- **Aligner**: beat r = bytes ``[DB-o, DB)`` of EG ``r - c - 1`` followed by bytes ``[0, DB-o)``
  of EG ``r - c`` (inverse rotation); WSTRB per byte = active body element byte (v0 read when the
  data arrives). With ``o != 0`` the first EG produces a beat only if ``lead`` is clear, and one
  zero EG is appended when the span needs one more beat. Beats go to a 4-entry W queue.
- **Bursts** (pip_lsu_wr): the same 16-beat block split as reads over the store's beat span
  ``[s_lo, s_lo + (vl - vs) * EEW - 1]``; a burst is loaded into the AW register when no older
  overlapping load is still receiving data, and a write-table entry is free (``WR_BURSTS``).
  Bursts of pages that are not ok (all their elements are inactive) are skipped: no AW, their W
  beats are dropped. AWID = low bits of the physical page number, so two writes that may overlap
  (same 4 KiB page) share an ID and stay ordered. AW attributes as for AR.
- **W**: beats are sent in AW order, each burst's beats only after its AW handshake, with WLAST
  on the burst's last beat. The last descriptor of a store marks its walk done.
- **B** (``o_axi_bready`` = 1): a response of ID x completes the oldest outstanding burst with ID
  x (the write table keeps, per entry, the older entries of the same ID). SLVERR/DECERR report a
  bus error (burst address, write). The store is *memory done* when all its bursts are walked
  and acknowledged.
- **Completion**: stores complete in order: when the oldest store is memory done, a completion
  token (no lane, ``last``, word 0) is sent; it has priority over a load token in the same cycle.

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

Scalar ordering handshake
-------------------------

A tag table of ``2*IB_DEPTH`` entries (pending store, pending load, committed) tracks every
vector memory instruction from its dispatch (``i_dmem_*``, set at the end of the dispatch cycle)
until its LIQ entry is memory done (a store: all its B responses received; a load: all its beats
received) or it is killed. ``o_ord_ready`` = ``i_ord_valid`` and no pending store at or older than
``i_ord_tag`` and, for ``i_ord_store``, no pending load at or older than it. It is combinational
from ``i_ord_*`` and ``i_disp_tag`` over the registered table (one 5-bit age compare per tag and
an OR). Timing: a last B response in cycle b makes the store memory done in b+1 and clears its
table bit at the end of b+1, so ``o_ord_ready`` rises in b+2 (the condition holds from b+1: one
cycle later, as the host interface allows). A store dispatched in cycle t is in the table from
t+1, the first cycle in which the host can name it. The condition never falls for a held
request.

Errors
------

- Translation faults and misaligned element addresses are precise (resolution). A partial
  instruction (``i_iss.vl`` = k) writes only elements ``[vs, k)``; beats fetched past k are
  drained.
- SLVERR/DECERR: the instruction completes; bytes of an errored read beat are written as zero;
  errored write bursts are not retried. ``o_buserr`` pulses (registered, one cycle after the
  event) with ``addr`` (the physical address of the errored beat for reads, the AWADDR of the
  burst for writes), ``resp``, ``write`` and the instruction's ``pc``. Each instruction reports
  its first error only (a load its first errored beat, a store its first errored B response). A
  read and a write error in the same cycle: the read is reported first, the write in the next
  cycle (one write event is held; a further write event while one is held is dropped: the control block logs only the first).
  Read errors are reported when the beat is released to the aligner (after commit), never for a
  killed load.

Idle and reset
--------------

``o_idle`` (registered) is high when the tag table has no pending instruction, the LIQ is empty,
no read-table or write-table entry is valid, and no translation is outstanding. Reset empties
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

Assertions
----------

AR/AW/W payload stable while valid and not ready; no burst crosses 4 KiB; WLAST on the burst's
last beat; R and B IDs name a valid entry; RLAST on the burst's last beat; outstanding
translations within ``XLATE_OUTSTANDING``; read-table, write-table and buffer occupancy within
their sizes; VRF requests held until granted; issue payload matches the LIQ entry at the issue
pointer; result credits never underflow; every FIFO with overflow/underflow checks.

Not built yet
-------------

- Strided and indexed accesses (narrow single-element transfers, element-by-element checks
  before commit, re-translation after commit, the one-page translation cache and the index read
  ``o_rreq[2]`` / ``RQ_LSU_IX``) and fault-only-first loads (``RESOL_TRIM``): their encodings
  are illegal at decode in this release step. The AR generator, read table and aligners take a
  per-access descriptor (address, beats), so narrow transfers extend them without restructuring.
- Segment accesses (next release).
