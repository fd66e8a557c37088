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
VRF_RD_LAT             2               2            grant to read data, cycles
====================== =============== ============ ==========================================

- Word ``w`` (absolute EG index, ``register * EGS_PER_REG + eg``) is in bank ``w[1:0]``, row
  ``w >> 2``, in every lane. Lane L holds bytes ``[8L, 8L+8)`` of the EG.
- Each bank of each lane is one ``pip_ram_1r1w`` of ``BANK_ROWS`` x 72 bits: data in bits
  [63:0], SECDED check bits in [71:64] (code of ``pip_secded_enc``/``pip_secded_dec``). At
  these sizes (1,152 and 576 bits) the wrapper builds the bank from flops.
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
o_slc_re[NLANES]           out   logic [NBANKS-1:0]                 bank read enable (cycle t)
o_slc_raddr[NLANES]        out   logic [NBANKS-1:0][ROW_W-1:0]      bank read row (cycle t)
o_slc_rq_bank[NLANES]      out   logic [NRQ-1:0][1:0]               bank of each requester's
                                                                    data (cycle t+2)
i_slc_rq_data[NLANES]      in    logic [NRQ-1:0][63:0]              lane word per requester
                                                                    (cycle t+2)
i_slc_ecc_single[NLANES]   in    logic [NBANKS-1:0]                 bank read had a
                                                                    corrected error (t+2)
i_slc_ecc_double[NLANES]   in    logic [NBANKS-1:0]                 bank read had an
                                                                    uncorrectable error (t+2)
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

``ROW_W = BANK_ROW_W`` (4 at Edge-DSP, 3 at Sensor-Hub).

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

Example: requests of ``RQ_A0_VS2`` (age 1, bank 2), ``RQ_A2_VS2`` (age 0, bank 2),
``RQ_A1_VD`` (age 0, bank 3) and ``RQ_A2_VD`` (age 0, bank 1). Port 6 has two requests of equal
age: ``RQ_A1_VD`` (index 7) wins over ``RQ_A2_VD`` (index 8). Bank 2: port winners ``RQ_A0_VS2``
and ``RQ_A2_VS2``; ``RQ_A2_VS2`` is older and is granted. Bank 3: ``RQ_A1_VD`` is granted.
Grants: ``RQ_A2_VS2`` and ``RQ_A1_VD``. ``RQ_A0_VS2`` lost only to a bank conflict
(``o_bank_conflict_cnt`` = 1); ``RQ_A2_VD`` lost at its port and is not counted, although bank 1
is free.

Timing of a read granted in cycle t

======== ==================================================================================
cycle    event
======== ==================================================================================
t        ``o_rgnt[i]`` high (combinational from ``i_rreq``, ``i_sb_head``); the bank read
         enable and row go to every slice and the RAM reads at the end of the cycle
t+1      ``o_rprog[i]`` = the granted request (valid, sb_id, role, word); RAM data is
         decoded and corrected; the slice registers the corrected word per bank
t+2      ``o_rrsp[i].valid`` high for one cycle, ``o_rrsp[i].data[L]`` = corrected lane word
         of lane L; the slice's ECC flags of that read are valid
t+2      ``o_bank_conflict_cnt`` reports the conflicts of the cycle t arbitration
t+3      ``o_ecc_evt``, ``o_ecc_single_cnt``, ``o_ecc_double_cnt`` report that read's errors
======== ==================================================================================

A requester that is granted in cycle t may present its next request in cycle t+1. The data is
valid only in cycle t+2; it is not held.

Write path
----------

- ``i_wr[c]`` with ``valid`` high writes ``data[L]`` (72-bit codeword) into bank
  ``word[1:0]``, row ``word >> 2`` of every lane L with ``lane_we[L]`` high, at the end of the
  cycle in which it is presented (the write channel's cycle t). No register in between: the
  write is visible to reads granted from cycle t+1; a read granted in cycle t of the same word
  returns the old word (read-during-write of the wrapper).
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

- Every bank read of a lane is decoded by ``pip_secded_dec`` in cycle t+1. A single error is
  corrected in the returned data; a double error returns the data as read. The RAM is not
  rewritten: the word stays in error until its next write and every read of it reports again.
- Per cycle up to NLANES * NBANKS bank reads may report an error. A slice flags a bank read
  (``o_ecc_single``/``o_ecc_double``) only for a functional read (not during scan shift or an
  MBIST access of that bank).
- Aggregation (cycle t+2, registered to t+3): candidate k = L * NBANKS + b for lane L, bank b.
  ``o_ecc_evt`` reports one of the cycle's errors: a double error before any single error,
  and among errors of the same kind the lowest k. Fields: ``dbl`` = uncorrectable,
  ``lane`` = L, ``word`` = the word read from bank b in cycle t, ``syndrome``.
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
  that bank (MBIST or functional); it is zero while the last MBIST read selected no VRF RAM, so the top level can OR it
  with other units' read data.
- MBIST is for an idle block: while ``i_mbist_en`` is high no read is granted, and functional
  writes to the bank that MBIST owns are lost (the v0 copy does not follow MBIST writes).
- ``i_scan_en`` goes to every wrapper of the slice; during scan shift the RAMs are neither read
  nor written and the slice reports no ECC event.

Assertions
----------

pip_vrf_ctrl: a request not granted stays valid with the same payload in the next cycle; a
grant only to a valid request; at most one grant per bank and per logical port; the highest
priority active request is granted; at most one write per bank per cycle; no request or write
during init; ``i_sb_head``, request valids and write valids never unknown after reset.
``pip_vrf_arb`` checks the grant rules themselves; pip_vrf_ctrl also checks that at most one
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

Not built
---------

Nothing of this unit's function is missing. The arbiter is two-stage (port, then bank) and
does not search for a maximum matching (see "Read path").
