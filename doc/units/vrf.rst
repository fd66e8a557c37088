Vector register file (VRF)
==========================

The VRF holds the 32 vector registers of VLEN bits, lane-sliced and banked as specified in the
architecture ("Vector register file"). It is built from two modules:

================ ============================= ================================================
module           instance                      function
================ ============================= ================================================
pip_vrf_ctrl     one, central (in pip_top)     read arbitration of the 13 requesters on 8
                                               logical read ports and 4 banks, write-channel
                                               routing, reset-time init, v0 flop copy, ECC
                                               event aggregation, error injection, MBIST
                                               select decode, read responses
pip_vrf_arb      inside pip_vrf_ctrl           the read arbiter (combinational)
pip_vrf_slice    one per lane (in pip_lane)    four 1R1W banks (pip_ram_1r1w), four SECDED
                                               decoders (pip_secded_dec), decode registers,
                                               per-requester lane-word multiplexers
================ ============================= ================================================

Files, in compile order (``rtl/vrf/vrf.f``): ``rtl/vrf/pip_vrf_arb.sv``,
``rtl/vrf/pip_vrf_ctrl.sv``, ``rtl/vrf/pip_vrf_slice.sv``. They use the common cells
``pip_arb_age``, ``pip_popcount``, ``pip_ram_1r1w`` and ``pip_secded_dec``.

Organisation
------------

Constants come from ``pip_pkg``:

====================== =============== ============ ==========================================
constant               Edge-DSP        Sensor-Hub   meaning
====================== =============== ============ ==========================================
NLANES                 4               2            lanes, one slice each
EGS_PER_REG            2               1            element groups per register
VRF_WORDS              64              32           words per lane (``word`` is 6 / 5 bits)
NBANKS                 4               4            banks per lane
BANK_ROWS              16              8            rows per bank (``row`` is 4 / 3 bits)
NRQ / NRPORTS          13 / 8          13 / 8       read requesters / logical read ports
NWCH                   4               4            write channels
VRF_RD_LAT             3               3            grant to read data, cycles: 3 with
                                                    the grant stage, 2 without ("Read
                                                    path")
====================== =============== ============ ==========================================

- Word ``w`` (absolute EG index, ``register * EGS_PER_REG + eg``) is in bank ``w[1:0]``, row
  ``w >> 2``, in every lane. Lane L holds bytes ``[8L, 8L+8)`` of the EG.
- Each bank of each lane is one ``pip_ram_1r1w`` of ``BANK_ROWS`` x 72 bits: data in bits
  [63:0], SECDED check bits in [71:64] (code of ``pip_secded_enc``/``pip_secded_dec``). By
  the wrapper's rule (the common-cells specification, "Flop or macro") a bank of 16 x 72 or
  8 x 72 bits (1,152 and 576) is two fakeregfile_32x46 side by side (fill 39 % and 19.6 %,
  above the 18.5 % at which the macro pays in area). Read timing: the macro's clock to read
  data is 218 ps (its Liberty file), and the stage after the RAM read holds only the SECDED
  decode and correct before the slice's decode register, so the RAM read stage ends at the
  macro and the correction keeps its own stage.
- Per lane and cycle a bank does at most one read and one write.

Ports of pip_vrf_ctrl
---------------------

All arrays are unpacked in the first (requester, channel or lane) dimension and packed below
it. Clock ``i_clk``, reset ``i_rst_n``. Every field of a struct other than ``valid`` (and every
data output qualified by a valid or enable) is undefined while that valid is low.

Read requests and responses (sequencers, PERM, LSU)

=================== ===== ============================ ==================================
port                dir   type                         meaning
=================== ===== ============================ ==================================
i_rreq[NRQ]         in    pip_vrf_rreq_t               request per requester (``RQ_*``),
                                                       held until granted
o_rgnt[NRQ]         out   logic                        grant, combinational in the
                                                       request cycle
o_rrsp[NRQ]         out   pip_vrf_rrsp_t               read data, VRF_RD_LAT cycles after
                                                       the grant, valid for one cycle
=================== ===== ============================ ==================================

Scoreboard

=================== ===== ============================ ==================================
i_sb_head           in    pip_sbid_t                   scoreboard entry of the oldest
                                                       executing instruction
o_rprog[NRQ]        out   pip_rprog_t                  read progress: the granted
                                                       request, one cycle after the grant
=================== ===== ============================ ==================================

Write channels (writeback)

=================== ===== ============================ ==================================
i_wr[NWCH]          in    pip_vrf_wr_t                 whole-word writes, at most one per
                                                       bank per cycle
=================== ===== ============================ ==================================

Status

=================== ===== ============================ ==================================
o_init_done         out   logic                        init sequence finished (registered)
o_v0                out   logic [VLEN-1:0]             flop copy of v0 (registered)
=================== ===== ============================ ==================================

Events and error injection (control block)

====================== ===== ========================= ==================================
o_ecc_evt              out   pip_ecc_evt_t             one ECC event per cycle (registered)
o_ecc_single_cnt       out   logic [ECC_CNT_W-1:0]     single errors in that cycle
o_ecc_double_cnt       out   logic [ECC_CNT_W-1:0]     double errors in that cycle
o_bank_conflict_cnt    out   logic [RQ_CNT_W-1:0]      requests that lost only to a bank
                                                       conflict (registered)
i_einj_valid           in    logic                     injection armed
i_einj_lane            in    logic [NLANES_W-1:0]      lane of the corrupted write
i_einj_bank            in    logic [1:0]               bank of the corrupted write
i_einj_flip            in    logic [71:0]              bits flipped in the stored codeword
o_einj_done            out   logic                     the corrupted write happens this cycle
====================== ===== ========================= ==================================

``ECC_CNT_W = $clog2(NLANES * NBANKS + 1)`` (5 at Edge-DSP, 4 at Sensor-Hub);
``RQ_CNT_W = $clog2(NRQ + 1)`` (4).

MBIST (from the top-level MBIST port)

=================== ===== ============================ ==================================
i_mbist_en          in    logic                        MBIST access this cycle
i_mbist_sel         in    logic [7:0]                  RAM select: lane * 4 + bank
i_mbist_we          in    logic                        1 write, 0 read
i_mbist_addr        in    logic [7:0]                  row
i_mbist_wdata       in    logic [71:0]                 write codeword
o_mbist_rdata       out   logic [71:0]                 read codeword, the cycle after the
                                                       read; zero for a select outside the
                                                       VRF
=================== ===== ============================ ==================================

Slice interface (lane-indexed: pip_top connects element [L] to the slice of lane L)

========================== ===== ================================== ==========================
o_slc_re[NLANES]           out   logic [NBANKS-1:0]                 bank read enable (cycle
                                                                    r, see below)
o_slc_raddr[NLANES]        out   logic [NBANKS-1:0][ROW_W-1:0]      bank read row (cycle r)
o_slc_rq_bank[NLANES]      out   logic [NRQ-1:0][1:0]               bank of each requester's
                                                                    data (cycle r+2)
i_slc_rq_data[NLANES]      in    logic [NRQ-1:0][63:0]              lane word per requester
                                                                    (cycle r+2)
i_slc_ecc_single[NLANES]   in    logic [NBANKS-1:0]                 bank read had a
                                                                    corrected error (r+2)
i_slc_ecc_double[NLANES]   in    logic [NBANKS-1:0]                 bank read had an
                                                                    uncorrectable error (r+2)
i_slc_ecc_syndrome[NLANES] in    logic [NBANKS-1:0][7:0]            syndrome of the bank read
o_slc_we[NLANES]           out   logic [NBANKS-1:0]                 bank write enable
o_slc_waddr[NLANES]        out   logic [NBANKS-1:0][ROW_W-1:0]      bank write row
o_slc_wdata[NLANES]        out   logic [NBANKS-1:0][71:0]           bank write codeword
o_slc_mbist_en[NLANES]     out   logic [NBANKS-1:0]                 MBIST owns the bank
o_slc_mbist_we[NLANES]     out   logic                              MBIST write
o_slc_mbist_addr[NLANES]   out   logic [ROW_W-1:0]                  MBIST row
o_slc_mbist_wdata[NLANES]  out   logic [71:0]                       MBIST write codeword
o_slc_mbist_rsel[NLANES]   out   logic [1:0]                        bank shown on the slice's
                                                                    MBIST read data
i_slc_mbist_rdata[NLANES]  in    logic [71:0]                       MBIST read codeword
========================== ===== ================================== ==========================

``ROW_W = BANK_ROW_W`` (4 at Edge-DSP, 3 at Sensor-Hub). Cycle r is the cycle in which the banks
read for a grant in cycle t: r = t + ``VRF_RD_LAT`` - 2, so t+1 with the grant stage (the read
enables and rows are then flop outputs) and t without it.

Ports of pip_vrf_slice
----------------------

The slice has the same signals seen from the lane, without the lane index: ``i_re``,
``i_raddr``, ``i_rq_bank``, ``o_rq_data``, ``o_ecc_single``, ``o_ecc_double``,
``o_ecc_syndrome``, ``i_we``, ``i_waddr``, ``i_wdata``, ``i_mbist_en``, ``i_mbist_we``,
``i_mbist_addr``, ``i_mbist_wdata``, ``i_mbist_rsel``, ``o_mbist_rdata`` (types as above, one
lane), plus ``i_scan_en`` (top-level scan enable, to every RAM wrapper). ``o_rq_data`` may also be
used inside pip_lane by a lane-local consumer: it is the lane word of ``o_rrsp[rq].data``.

Read path
---------

Arbitration (cycle t, combinational, ``pip_vrf_arb``)

A request is *active* when ``i_rreq[i].valid`` is high, the init sequence has finished
(``o_init_done``) and ``i_mbist_en`` is low; otherwise nothing is granted.

- Age: ``age(i) = (i_rreq[i].sb_id - i_sb_head) mod SB_DEPTH``. Requester i has priority
  over j when ``age(i) < age(j)``, or the ages are equal and ``i < j`` (requester index,
  ``RQ_*``).
- Port stage: for each logical port p, the *port winner* is the active requester of highest
  priority among those with ``rq_port(i) == p`` (ports 0 to 5 have one requester each; port 6
  has ``RQ_A0_VD``, ``RQ_A1_VD``, ``RQ_A2_VD``; port 7 has ``RQ_PERM``, ``RQ_LSU_ST``,
  ``RQ_LSU_LD``, ``RQ_LSU_IX``).
- Bank stage: for each bank b, the port winner of highest priority among those with
  ``i_rreq[i].word[1:0] == b`` is granted.
- ``o_rgnt[i]`` is high for the granted requesters: at most one per logical port and one per
  bank, so at most four per cycle. The active request of highest priority overall is always
  granted.
- Bank conflict: a port winner that is not granted lost only to a bank conflict. Their number
  is ``o_bank_conflict_cnt``. A request that lost at its port is not counted, and it is not
  granted even if its bank is free in that cycle (the arbiter is two-stage, not a maximum
  matching).

Structure of ``pip_vrf_arb``. The rules above are evaluated in a flat form, so that the
request-to-grant path has no serial port-then-bank chain: the priority of i over j comes from a
compare of the two sb_ids and one compare of each sb_id with ``i_sb_head`` (both at or above
the head, or both below it: the smaller sb_id is older; otherwise the one at or above the head
is older), which equals the order of the ages without the subtract; i is a port winner when no
active member of its port has priority over it; i is granted when it is a port winner and no
port winner of another port reads the same bank (``word[1:0]``, compared pairwise) with
priority over it. In simulation (without ``SYNTHESIS``) the module also forms, pair by pair, a
reference of both stages over the subtracted ages and asserts that it gives the same port
winners and grants.

Example: requests of ``RQ_A0_VS2`` (age 1, bank 2), ``RQ_A2_VS2`` (age 0, bank 2),
``RQ_A1_VD`` (age 0, bank 3) and ``RQ_A2_VD`` (age 0, bank 1). Port 6 has two requests of equal
age: ``RQ_A1_VD`` (index 7) wins over ``RQ_A2_VD`` (index 8). Bank 2: port winners ``RQ_A0_VS2``
and ``RQ_A2_VS2``; ``RQ_A2_VS2`` is older and is granted. Bank 3: ``RQ_A1_VD`` is granted.
Grants: ``RQ_A2_VS2`` and ``RQ_A1_VD``. ``RQ_A0_VS2`` lost only to a bank conflict
(``o_bank_conflict_cnt`` = 1); ``RQ_A2_VD`` lost at its port and is not counted, although bank 1
is free.

Timing of a read granted in cycle t, ``VRF_RD_LAT`` = 3 (grant stage)

======== ==================================================================================
cycle    event
======== ==================================================================================
t        ``o_rgnt[i]`` high (combinational from ``i_rreq``, ``i_sb_head``); the bank read
         enable and row of each bank are registered (grant stage)
t+1      the registers drive the bank read enable and row of every slice and the RAM reads
         at the end of the cycle; ``o_rprog[i]`` = the granted request (valid, sb_id, role,
         word)
t+2      RAM data is decoded and corrected; the slice registers the corrected word per bank;
         ``o_bank_conflict_cnt`` reports the conflicts of the cycle t arbitration
t+3      ``o_rrsp[i].valid`` high for one cycle, ``o_rrsp[i].data[L]`` = corrected lane word
         of lane L (t + ``VRF_RD_LAT``); the slice's ECC flags of that read are valid
t+4      ``o_ecc_evt``, ``o_ecc_single_cnt``, ``o_ecc_double_cnt`` report that read's errors
======== ==================================================================================

A requester that is granted in cycle t may present its next request in cycle t+1. The data is
valid only in cycle t + ``VRF_RD_LAT``; it is not held.

``VRF_RD_LAT`` = 2 leaves the grant stage out: the bank read enables and rows go to the slices
combinationally from the arbitration and the banks read in t; decode in t+1; ``o_rrsp`` and
the slice's ECC flags in t+2; ``o_ecc_evt`` and the counts in t+3; ``o_rprog`` and
``o_bank_conflict_cnt`` as above. ``pip_vrf_ctrl`` accepts only 2 and 3 (elaboration check).

The grant stage exists for timing: arbitration (age, port stage, bank stage) and the row select
fill one cycle, and the bank's read address path (row decode of every lane's four banks)
starts from a flop in the next one (architecture, "Pipelines": bank request/grant and RAM read
are separate stages). It costs one cycle of read latency and no throughput: a requester still
gets one grant per cycle. Requesters take the latency from ``pip_pkg::VRF_RD_LAT``; a stream
that recycles a credit or a data slot per read needs one more entry for the same rate (see
"Requester queues" below). Read progress stays at t+1: the write that a WAR check protects
cannot happen before t+3 (hazard check in t+2 at the earliest), after the bank read of t+1.

Requester queues
----------------

A requester that reserves a queue entry (a credit or a data slot) when it issues a read and frees
it when its consumer takes the data keeps one read per cycle only with as many entries as cycles
in that loop. Every such depth is derived from ``VRF_RD_LAT`` in the requester:

- Sequencer operand stream (``pip_seq_opq``): a credit taken at launch in cycle l is back for a
  launch in l + ``VRF_RD_LAT`` + 2 (request visible in l+1, grant in l+1 at the earliest, data
  in l+1+``VRF_RD_LAT``, popped on arrival, credit returned at the end of that cycle), plus s
  cycles while the data waits for a skewed stream: ``OPQ_DEPTH >= VRF_RD_LAT + 2 + s``.
  ``pip_seq`` sets ``OPQ_DEPTH = VRF_RD_LAT + 4`` (s = 2: three streams that start in the same
  bank), 7 entries at ``VRF_RD_LAT`` = 3; its micro-op queue has the same depth.
- LSU store data (``pip_lsu_st``, ``SDD`` slots) and old destination of loads (``pip_lsu_ld``,
  ``OLDD`` slots): a slot reserved at the stepper's fire in cycle f is free for a fire in
  f + ``VRF_RD_LAT`` + 3 (read register, grant, data, a data queue without fall-through, the
  registered reservation count), so one EG per cycle needs ``VRF_RD_LAT + 3`` slots, which is
  what both have (6 at ``VRF_RD_LAT`` = 3); a lost grant costs a cycle.
- PERM (``pip_perm_rdq``): a launched step leaves its queue at its grant, not at its data, so
  ``RDQ_DEPTH`` does not depend on the read latency, and the delay line to the data cycle is
  ``VRF_RD_LAT`` registers. The unit's old-destination credits (``OLDQ_DEPTH``) and result
  credits are taken at launch and come back after ``1 + VRF_RD_LAT + Lc`` cycles and more
  (PERM specification, "Credits, throughput and latency"): a slide without old-destination
  reads sends 8 tokens per 12 cycles at ``VRF_RD_LAT`` = 3 (per 11 at 2).

Write path
----------

- ``i_wr[c]`` with ``valid`` high writes ``data[L]`` (72-bit codeword) into bank
  ``word[1:0]``, row ``word >> 2`` of every lane L with ``lane_we[L]`` high, at the end of the
  cycle in which it is presented (the write channel's cycle t). No register in between: a read
  returns the words written before the cycle in which its bank reads, and a read of the same
  word in cycle t returns the old word (read-during-write of the wrapper). With the grant stage
  the write is thus visible to reads granted from cycle t (they read in t+1), without it to
  reads granted from t+1.
- At most one write per bank per cycle (writeback rule). Two valid channels on the same bank
  are a design error caught by an assertion; the stored result is then undefined.
- ``i_wr[c].valid`` with ``lane_we`` all zero writes nothing.

Reset-time init
---------------

- The cycle after reset is released (the first rising edge with ``i_rst_n`` high is the end of
  init cycle 0), the controller writes row k of all four banks of every lane in init cycle k,
  k = 0 .. BANK_ROWS-1, with the all-zero codeword (zero data, zero check bits, a valid code
  word). ``o_init_done`` is high from init cycle BANK_ROWS on: 16 cycles at Edge-DSP, 8 at
  Sensor-Hub. While reset is asserted row 0 is written with zero every cycle.
- During init nothing is granted and ``i_wr`` is ignored (the init writes own the write
  ports). Dispatch is held until ``o_init_done``, so no request or write arrives; an
  assertion flags a valid request or write during init.
- The v0 copy is cleared by the init writes of v0's words.

v0 copy
-------

``o_v0`` is a register of VLEN bits that always equals the data bits of v0 in the banks: lane L
of EG j of v0 is ``o_v0[(j*NLANES+L)*64 +: 64]``. On every bank write of a v0 word (words 0 to
EGS_PER_REG-1: bank j, row 0) it takes the written lane word's data bits [63:0] in the enabled
lanes, in the same edge as the RAM, so it shows the new value from cycle t+1 of a write in cycle
t. An injected error (below) corrupts only the RAM copy; the v0 copy takes the data before
the injection. MBIST writes do not update it.

SECDED and ECC events
---------------------

- Every bank read of a lane (in cycle r = t + ``VRF_RD_LAT`` - 2 for a grant in t) is decoded by
  ``pip_secded_dec`` in cycle r+1. A single error is
  corrected in the returned data; a double error returns the data as read. The RAM is not
  rewritten: the word stays in error until its next write and every read of it reports again.
- Per cycle up to NLANES * NBANKS bank reads may report an error. A slice flags a bank read
  (``o_ecc_single``/``o_ecc_double``) only for a functional read (not during scan shift or an
  MBIST access of that bank).
- Aggregation (cycle r+2, registered to r+3): candidate k = L * NBANKS + b for lane L, bank b.
  ``o_ecc_evt`` reports one of the cycle's errors: a double error before any single error,
  and among errors of the same kind the lowest k. Fields: ``dbl`` = uncorrectable,
  ``lane`` = L, ``word`` = the word granted on bank b in cycle t, ``syndrome``.
  ``o_ecc_single_cnt`` and ``o_ecc_double_cnt`` count all errors of the cycle, so the number
  of errors not logged is ``o_ecc_single_cnt + o_ecc_double_cnt - o_ecc_evt.valid``. The
  control block logs the event, counts both counts and raises the interrupts.

Error injection
---------------

While ``i_einj_valid`` is high, the first functional write (after init) that writes lane
``i_einj_lane`` of bank ``i_einj_bank`` stores its codeword XOR ``i_einj_flip`` in that lane
and bank; ``o_einj_done`` is high in that cycle (combinational). The control block clears its
request on ``o_einj_done``, so exactly one write is corrupted. One bit set in ``i_einj_flip``
gives a single error on the next read of that word, two bits a double error.

MBIST and scan
--------------

- One MBIST port reaches every bank: ``i_mbist_sel = L * 4 + b`` selects bank b of lane L;
  other select values access no VRF RAM. With ``i_mbist_en`` high the selected wrapper performs
  one MBIST access in that cycle at row ``i_mbist_addr`` (a write of ``i_mbist_wdata`` when
  ``i_mbist_we`` is high, else a read). A row at or above BANK_ROWS is not accessed (a read of
  it counts as a read of no VRF RAM).
  ``o_mbist_rdata`` shows the codeword read in cycle t from cycle t+1 until the next read of
  that bank (MBIST or functional); it is zero while the last MBIST read selected no VRF RAM, so
  the top level can OR it with other units' read data.
- MBIST is for an idle block: while ``i_mbist_en`` is high no read is granted, and functional
  writes to the bank that MBIST owns are lost (the v0 copy does not follow MBIST writes).
  With the grant stage, a read granted in the cycle before ``i_mbist_en`` rises reads its bank
  in the first MBIST cycle, where MBIST owns the bank if it selects it: its data is then not
  valid and no ECC flag is raised, so requests stop at least one cycle before MBIST starts.
- ``i_scan_en`` goes to every wrapper of the slice; during scan shift the RAMs are neither read
  nor written and the slice reports no ECC event.

Assertions
----------

pip_vrf_ctrl: a request not granted stays valid with the same payload in the next cycle; a
grant only to a valid request; at most one grant per bank and per logical port; the highest
priority active request is granted; at most one write per bank per cycle; no request or write
during init; ``i_sb_head``, request valids and write valids never unknown after reset.
``pip_vrf_arb`` checks the grant rules themselves (oldest active request granted, no grant
without a request, at most one grant per logical port and per bank, conflict flags, each bank's
read enable and word) and that its port winners and grants equal those of the two-stage
reference; each check is one expression, proved by k-induction at both configurations (the test
plan, "Formal"); pip_vrf_ctrl also checks that at most one
(lane, bank) write takes the injected error and that the MBIST select decodes to at most one
RAM. pip_vrf_slice: read, write, MBIST and scan enables never unknown after reset; no bank read
flagged both single and double.

Integration
-----------

- pip_top instantiates one pip_vrf_ctrl and, through pip_lane, one pip_vrf_slice per lane, and
  connects element [L] of every ``o_slc_*``/``i_slc_*`` array to the slice of lane L.
- ``o_rrsp`` feeds the requesters' ``i_rrsp`` (``RQ_*`` order); ``o_rprog`` the scheduler's
  ``i_rprog``; ``o_init_done`` the host interface's ``i_vrf_init_done``; ``o_v0`` every
  channel's ``i_v0``; the event and injection ports the control block; ``i_wr`` the
  writeback's ``o_vrf_wr``.
- The slice must be clocked whenever the controller drives its read or write enables (the VRF
  is written in every lane by every vector instruction): a per-lane clock gate must not close
  while the VRF has traffic, or the slice must sit on the ungated clock.

Timing
------

Run: ``make synth SYN_TOP=pip_vrf_ctrl CONFIG=edge_dsp`` (:doc:`syn`: the flow's mapping at the
slow corner, OpenSTA at 2,000 ps with 800 ps of the period outside each port), unplaced
netlist, once with each value of ``VRF_RD_LAT`` in the package; the first two rows are the
arbiter in two stages of ``pip_arb_age`` with the request registers loaded on the grant, the
last row is the design as built. Worst setup slack in ps, slow corner (WC) per path class and
fast corner (BC) overall:

========== ========== ====== ======= ====== ======= ====== ===== ============================
VRF_RD_LAT arbiter    cells  reg-reg in-reg reg-out in-out BC    worst path (WC)
========== ========== ====== ======= ====== ======= ====== ===== ============================
2          two-stage  17,054 1,179   439    380     -382   -3    ``i_rreq`` -> ``o_slc_raddr``
3          two-stage  17,224 1,180   425    438     -322   24    ``i_rreq`` -> ``o_rgnt``
3          flat       16,389 1,242   470    606     -184   88    ``i_sb_head`` -> ``o_rgnt``
========== ========== ====== ======= ====== ======= ====== ===== ============================

Without the grant stage the arbitration (age subtract, port stage, bank stage) and the row
select run from the request ports into every slice's read row: -382 ps as a unit, and inside
pip_top the path continues into the row decode of every bank of every lane. With the grant stage
``o_slc_re`` and ``o_slc_raddr`` are flop outputs. The remaining port-to-port path is the grant
itself: the request protocol answers a request in its own cycle (held until granted, the next
request in the next cycle), so the path is judged in pip_top, where it runs from the
requesters' request registers through the arbiter into their queue pop logic. Two changes of
the built design shorten it: the flat arbiter (see "Read path"; the age subtract and the
serial port-then-bank chain leave the path), and the progress and bank-select registers load
every valid request instead of the granted one (their contents are used only after a grant),
so that the grant drives no register enables; together 138 ps and 835 cells less.

Inside the block (run outside the suite, not a make target: pip_sched, pip_vrf_ctrl and
``pip_seq #(0)`` connected as in pip_top in a measurement wrapper, synthesized and timed with
the same flow settings, SDC and ``VRF_RD_LAT`` = 3; 93,222 cells) the grant path is register to
register: from a sequencer stream's request queue through the arbiter into another stream's
queue state it has +1,079 ps at the slow corner and +1,533 ps at the fast corner; the worst
register-to-register path of the wrapper has +1,044 ps. The requesters of the LSU and PERM
were not part of that run.

Not run: placement, Sensor-Hub, ``make synth`` of Edge-DSP pip_top.

Not built
---------

Nothing of this unit's function is missing. The arbiter is two-stage (port, then bank) in its
rules and does not search for a maximum matching (see "Read path").

The package sets ``VRF_RD_LAT`` = 3 (grant stage); 2 is kept as a supported value of
``pip_vrf_ctrl`` and of the requesters, whose queue depths and latencies follow the package
("Requester queues"). The VRF unit bench (``dv/tests/vrf``) and the sequencer, cluster-channel
and PERM benches take the latency from the package and check either value.
