Pipit-VPU architecture
======================

Pipit-VPU is a RISC-V "V" Vector Extension 1.0 coprocessor for in-order RV64 host cores. This
document is the project's specification of the partition, the data flow between units, the
pipelines, chaining, ordering, flow control and error handling. Signal-level contracts of the
host are in :doc:`host-interface`, top-level ports and integration rules in :doc:`integration`,
and each unit's microarchitecture in ``doc/units/``. Shared types are defined in the package
``pip_pkg`` (``rtl/pkg/pip_pkg.sv``); every struct named below is declared there.

The partition follows the vector unit of the reference document *Design of a High Performance
Vector Processor Based on RISC-V Architecture* (section 2.2, "VPU architecture"): instruction
buffer, decoder, scheduler, load-store unit, per-channel arithmetic control, VALU, writeback
with four write channels and a register file with eight read channels, with the floating-point
and multiply/divide hardware shared with the scalar side.

Configurations
--------------

A configuration is selected by its file list (``rtl/edge_dsp.f`` or ``rtl/sensor_hub.f``), which
compiles that configuration's ``pip_cfg_pkg``; nothing in the RTL is edited. ``pip_cfg_check``
rejects illegal combinations at elaboration.

=============================== =============== =================
parameter                       Edge-DSP (main) Sensor-Hub
=============================== =============== =================
VLEN / ELEN                     512 / 64        128 / 64
lanes x 64 bit (DLEN)           4 (256)         2 (128)
element groups (EG) per register 2              1
AXI4 data width                 256             128
read bursts in flight           24              8
write bursts in flight          8               8
instruction buffer entries      16              8
scoreboard entries              8               8
read data buffer                256 beats       128 beats
physical address width          56              56
=============================== =============== =================

The read data buffer deviates from the architect's table (64 and 16 beats): it is sized for
full R rate at the requirements' longest memory latency at Edge-DSP and for the read table's 8
bursts of 16 beats at Sensor-Hub (LSU specification, "Queue and buffer sizes").

An element group (EG) is DLEN bits: one 64-bit word in every lane. It is the unit of work of
micro-ops, VRF access, chaining and writeback. VRF words are addressed by their absolute EG
index ``word = register * EGS_PER_REG + eg``; a register group of LMUL registers is a contiguous
range of words.

Block diagram
-------------

::

  host --dispatch/commit/flush--> pip_hif (IB) --> pip_dec (decode, legality)
   ^  <--resolution/completion--     |    \
   |                                 |     +--> pip_lsu front end (span, translate, AR run-ahead)
   |                                 v
   |                           pip_sched (in-order issue, scoreboard, hazards)
   |                 +-----------+---+-------+-----------+----------+
   |                 v           v           v           v          v
   |             pip_seq#0   pip_seq#1   pip_seq#2    pip_perm   pip_lsu back end
   |              (VALU)     (MUL/DIV)     (FP)                    (AXI4 R/W, B)
   |                 |           |           |           |          |
   |                 +-----------+---- result queues ----+----------+
   |                                         v
   |                       pip_wb (4 write channels, merge, ECC, retire)
   |                                         v
   |           pip_lane x NLANES: pip_vrf_slice (4 banks, SECDED) + pip_valu_lane
   |           pip_vrf_ctrl: bank arbitration for 13 requesters on 8 logical ports, init, v0 copy
   +-- scalar F/D/M port --> shared cluster (lane 0)           pip_ctrl: APB4 registers

Units, folders and top modules
------------------------------

================ ============ ===================================================================
unit             folder       top module(s) and what it owns
================ ============ ===================================================================
host interface   rtl/hif      pip_hif: IB, speculation, commit/flush, resolution order, quiesce
decoder          rtl/dec      pip_dec: RVV 1.0 decode, legality, EEW/EMUL, ``pip_dec_t``
scheduler        rtl/sched    pip_sched: in-order issue, scoreboard, hazard checks, retire free
sequencer        rtl/seq      pip_seq (parameter CH): EG stepping, operand streams, mask, vstart
VALU             rtl/valu     pip_valu_lane (one per lane, in pip_lane)
writeback        rtl/wb       pip_wb: result queues, write channels, merge, ECC encode, retire
VRF              rtl/vrf      pip_vrf_ctrl (central), pip_vrf_slice (one per lane, in pip_lane)
LSU              rtl/lsu      pip_lsu: front end, back end, read table, AXI4 master, ordering
top              rtl/top      pip_top (the only integration point), pip_lane, pip_cfg_check
common cells     rtl/common   FIFOs, skid, credits, arbiters, RAM and clock-gate wrappers, SECDED
================ ============ ===================================================================

Channel classes are fixed by opcode (``pip_dec_t.unit``): ARITH0 takes everything the VALU
executes; ARITH1 every integer multiply and every iterative operation; ARITH2 the rest of
floating point; PERM slides, gathers, compress, reductions, vcpop/vfirst/vmsbf/vmsif/vmsof/viota
and vmv.x.s/vfmv.f.s; the LSU every memory instruction. Functional units are never contended
between channels.

Instruction life cycle
----------------------

1. **Dispatch.** The host writes an entry (``pip_disp_t``) into the instruction buffer (IB). The
   entry's tag is its IB index plus a wrap bit, assigned in dispatch order.
2. **Decode.** ``pip_dec`` decodes each entry once, in order, in a two-stage pipeline (one
   instruction per cycle) and returns ``pip_dec_t``. A non-memory instruction resolves at decode:
   legal ones as ``RESOL_OK``, illegal ones as ``RESOL_TRAP`` with cause 2 and tval = instruction
   bits.
3. **Memory front end.** ``pip_lsu`` takes decoded memory entries in order from the IB, computes
   their page span, checks element alignment, translates each 4 KiB page and resolves the
   instruction (``RESOL_OK``, ``RESOL_TRAP`` at element k, or ``RESOL_TRIM`` for a
   fault-only-first load). For idempotent pages of unit-stride, mask and whole-register loads it
   issues AXI reads before commit (run-ahead) into the read table.
4. **Resolution** is reported to the host in program order, one per cycle.
5. **Commit and flush.** The host commits entries in order after their resolution; a flush kills
   a tag and every younger entry in one cycle. Killed entries are never issued; their outstanding
   reads drain silently.
6. **Issue.** ``pip_sched`` takes the oldest entry when it is committed and resolved, allocates a
   scoreboard entry (8 entries, in order) and issues it (``pip_iss_t``) to its unit when that unit
   is ready, at most one instruction per cycle. The IB entry is freed at issue.
7. **Execution.** A unit steps EG micro-ops over the body ``[vstart, vl)``; every micro-op is
   checked by the scoreboard for RAW, WAR and WAW hazards at EG granularity.
8. **Writeback and retirement.** Results enter credit-reserved result queues in ``pip_wb``, are
   merged (mask/tail policy), ECC-encoded and written through four write channels. An
   instruction is done when its last result is written; instructions retire in order, free their
   scoreboard entry and report completion (``pip_cpl_t``) to the host.

Pipelines
---------

An arithmetic micro-op passes: hazard check, bank request and grant, RAM read, SECDED
correction, operand alignment (widening, narrowing, mask bits), functional unit, result queue,
write arbitration, merge and ECC encode, RAM write. Each stage holds at most one 64-bit add's
worth of logic (2 ns at the slow corner). VRF read data is valid ``VRF_RD_LAT`` = 3 cycles after
the grant (grant register, RAM read, SECDED correction). VALU latency is 1 to 2 cycles, integer multiply 3, FMA 5, FP miscellaneous 2 to 3;
divide and square root are iterative.

A sequencer takes its next instruction in the cycle after the previous instruction's last
micro-op: there is no bubble between instructions in a channel. EG micro-ops cover only EGs that
hold body elements; an EG past vl is never written, and vl = 0 or vstart >= vl writes nothing (the
instruction still produces a completion token).

Scoreboard and chaining
-----------------------

Each of the eight scoreboard entries holds, for an executing instruction: its destination word
range ``[wr_lo, wr_hi]`` and write pointer (next word to be written), and for each source role
(``ROLE_VS2``, ``ROLE_VS1``, ``ROLE_VS3``) its word range and read pointer, whether the role is
read out of order, and whether the instruction reads v0. ``lo`` is the first word of the
operand's register group and ``hi`` the EG holding element vl-1, at the operand's EEW
(mask-layout operands: one bit per element); the range is empty when vl = 0 or vstart >= vl.
``lo`` does not follow vstart, because a single-element operand (vmv.s.x, vfmv.s.f) accesses
element 0 whatever vstart is; with vstart > 0 the pointer passes the prestart words at the
first access. Pointers start at ``lo`` at issue.

A micro-op of instruction I requesting to read word a (role r) and/or write word w proceeds when,
for every older entry E:

* RAW: if E writes a, then E is done, or E writes in order and ``a < E.wr_ptr``;
* WAR: if E reads w in role s, then E is done, or E reads s in order and ``w < E.rd_ptr[s]``;
* WAW: if E writes w, then E is done or ``w < E.wr_ptr``;
* v0: if I reads v0 (mask or carry), every older writer of v0 is done; a write to a v0 word waits
  until every older instruction that reads v0 is done (all channels read the flop copy of v0).

Read pointers advance on VRF grants (``pip_rprog_t`` from ``pip_vrf_ctrl``); write pointers on
VRF writes (``pip_wprog_t`` from ``pip_wb``). A write of word w at cycle t is visible to a
hazard check at t+1, whose read reaches the RAM at t+2 at the earliest, so a consumer's first
operand read request follows the producer's write of EG 0 by two cycles. Consumers that read a
source out of order (vrgather, slide-down, reductions, index operands read after commit) wait for
the producer's completion. Every wait points at an older instruction, so no cycle of waits can
form. Old-destination reads for undisturbed merges need no WAR check: an older writer of the same
word is covered by WAW.

Vector register file
--------------------

Layout: EG j of a register holds bytes ``[j*DLEN/8, (j+1)*DLEN/8)`` of its memory image; lane L
holds bytes ``[8L, 8L+8)`` of every EG. Word w lives in bank ``w[1:0]``, row ``w >> 2``;
consecutive EGs of a group rotate through the four banks. Each lane has four 1R1W banks of
72-bit words (SECDED (72,64), data in bits [63:0], check bits in [71:64]) behind the common RAM
wrapper.

Thirteen read requesters (``RQ_*`` in ``pip_pkg``) share eight logical read ports: ARITH0, ARITH1
and ARITH2 have a vs2 and a vs1 port each; the three channels share the third-operand port (vd as
accumulator or old destination); PERM and the LSU (store data, index, old destination of loads)
share the eighth. ``pip_vrf_ctrl`` grants at most one read per bank and per logical port per
cycle, oldest instruction first (age = scoreboard position from the head). Requesters hold a
request until it is granted; each operand stream runs ahead into its own queue (depth at least
3), so streams that start in the same bank skew by a cycle and then run conflict-free.

Four write channels carry whole-word writes (``pip_vrf_wr_t``), at most one per bank per cycle.
After reset an init sequence writes zero with valid ECC to every word (``BANK_ROWS`` cycles);
dispatch is not ready until it ends. A flop copy of v0 (VLEN bits) is updated on every write to a
v0 word and feeds mask and carry bits to every channel without a read port.

SECDED: a single-bit error is corrected on read, logged (``pip_ecc_evt_t``) and counted; the
word is fixed by its next write. A double error is logged, raises the ECC interrupt, and the data
is used as read.

Writeback
---------

Each result source (ARITH0, ARITH1, ARITH2, PERM, LSU) pushes ``pip_res_t`` tokens into its own
``RESQ_DEPTH``-entry queue in ``pip_wb``; a source launches a micro-op into its pipeline only
with a credit in hand, so no functional-unit pipeline ever stalls. Up to four queue heads are
written per cycle, at most one per bank, oldest instruction first. The merge takes, per byte,
``be_new ? data : (be_one ? 8'hFF : old)``: the producer computes the byte enables from mask,
vstart, vl and policy (active body bytes new; inactive body bytes ones if mask-agnostic, else
old; tail bytes in a written word ones if tail-agnostic, else old; prestart bytes old). Mask
destinations are always tail-agnostic. Lanes whose ``lane_we`` is clear are not written. A token
with ``last`` set marks the instruction done; tokens with no lane enabled are completion tokens
(no write). Retirement is in order; completion carries the OR of the instruction's fflags and
vxsat, and the scalar result. A partial instruction (trap at element k) executes elements
``[vstart, k)`` with tail undisturbed, so nothing at or past k changes.

Vector LSU
----------

Front end (before commit) and back end (after commit) are separate pipelines with separate load
and store paths. AXI4 INCR bursts of up to 16 beats never cross a 4 KiB boundary; every read
table entry owns one ARID; every beat has a read-data-buffer slot reserved when its AR is issued,
so RREADY and BREADY are always high; out-of-order returns are released in order, one EG per
cycle, into the LSU result queue. Writes go AW and W in order, up to 8 bursts outstanding;
possibly overlapping writes use the same AWID. A load waits for every older overlapping store's
B; a store waits for every older overlapping load's last beat. Translation faults and misaligned
element addresses are precise; SLVERR and DECERR are not: the instruction completes, errored read
bytes are written as zero, the first error is logged and the bus-error interrupt raised.

Flow control and deadlock rules
-------------------------------

Valid/ready everywhere; every FIFO and credit counter has concurrent assertions on overflow and
underflow. Commit and flush are always accepted. R and B are never back-pressured.
Functional-unit pipelines never stall. VRF bank, write-channel and read-port arbiters favour the
oldest instruction, so the instruction that retires next always progresses. All waits point at
older instructions or at the memory system.

Unit boundaries
---------------

The ports below are the contracts between units (clock ``i_clk`` and reset ``i_rst_n`` on every
unit are omitted). Arrays are unpacked unless stated.

``pip_hif`` (host interface and IB):
  host dispatch ``i_disp_valid``, ``o_disp_ready``, ``i_disp`` (pip_disp_t), ``o_disp_tag``;
  resolution ``o_resol_valid``, ``o_resol`` (pip_resol_t); ``i_commit_valid``;
  ``i_flush_valid``, ``i_flush_tag``; ``i_quiesce_req``, ``o_quiesce_ack``, ``o_mem_idle``;
  decoder ``o_dec_valid``, ``o_dec_tag``, ``o_dec_disp`` (pip_disp_t), ``i_decd_valid``,
  ``i_decd_tag``, ``i_decd`` (pip_dec_t);
  LSU front end ``o_mfe_valid``, ``o_mfe_tag``, ``o_mfe_ent`` (pip_ibent_t), ``i_mfe_ready``,
  ``i_mres_valid``, ``i_mres`` (pip_resol_t);
  broadcasts ``o_commit_valid``, ``o_commit_tag`` (tag just committed), ``o_kill_valid``,
  ``o_kill_tag`` (this tag and all younger entries die);
  issue ``o_iss_valid``, ``o_iss_tag``, ``o_iss_ent`` (pip_ibent_t), ``o_iss_vl`` (effective vl),
  ``o_iss_partial``, ``i_iss_ready``; ``o_ib_wait`` (oldest entry present but not committed or
  not resolved); ``i_vrf_init_done``, ``i_sb_empty``, ``i_lsu_idle``.

``pip_dec``: ``i_valid``, ``i_tag``, ``i_disp`` (pip_disp_t), ``i_kill_valid``,
  ``i_kill_tag``; ``o_valid``, ``o_tag``, ``o_dec`` (pip_dec_t). Two cycles, fully pipelined.

``pip_sched``: from the IB ``i_iss_valid``, ``i_iss_tag``, ``i_iss_ent``, ``i_iss_vl``,
  ``i_iss_partial``, ``o_iss_ready``, ``i_ib_wait``; to units ``o_unit_valid[NUNITS]``,
  ``i_unit_ready[NUNITS]``, ``o_iss`` (pip_iss_t), ``o_alloc`` (pip_alloc_t);
  hazards ``i_hz_req[NHZ]`` (pip_hz_req_t), ``o_hz_ok[NHZ]``; progress ``i_rprog[NRQ]``
  (pip_rprog_t), ``i_wprog[NWCH]`` (pip_wprog_t); ``i_retire_valid``, ``i_retire_sb``;
  ``o_sb_head``, ``o_sb_empty``, ``o_stall`` (pip_stall_t).

``pip_seq #(CH)``: ``i_iss_valid``, ``o_iss_ready``, ``i_iss`` (pip_iss_t); ``o_hz_req``,
  ``i_hz_ok``; VRF ``o_rreq[3]`` (pip_vrf_rreq_t, index = role), ``i_rgnt[3]``, ``i_rrsp[3]``
  (pip_vrf_rrsp_t); ``i_v0`` (VLEN bits); functional-unit request and result buses to and from the
  lanes (types in ``pip_valu_pkg``); ``o_res`` (pip_res_t), ``i_res_credit``; ``o_idle``.

``pip_valu_lane`` (in pip_lane): lane-local functional unit behind the ARITH0 sequencer.

``pip_wb``: ``i_res[NRES]`` (pip_res_t), ``o_res_credit[NRES]``; ``o_vrf_wr[NWCH]``
  (pip_vrf_wr_t); ``o_wprog[NWCH]`` (pip_wprog_t); ``i_alloc`` (pip_alloc_t); ``i_sb_head``;
  ``o_retire_valid``, ``o_retire_sb``; ``o_cpl_valid``, ``o_cpl`` (pip_cpl_t).

``pip_vrf_ctrl``: ``i_rreq[NRQ]`` (pip_vrf_rreq_t), ``o_rgnt[NRQ]``, ``o_rprog[NRQ]``;
  ``i_sb_head``; ``i_wr[NWCH]`` (pip_vrf_wr_t); bank control to the slices; ``o_init_done``;
  ``o_v0`` (VLEN bits); ECC events from the slices and ``o_ecc_evt`` (pip_ecc_evt_t); MBIST.
  ``pip_vrf_slice`` (one per lane) holds the four banks and the SECDED decoders and returns each
  requester's lane word.

``pip_lsu``: front end ``i_mfe_valid``, ``i_mfe_tag``, ``i_mfe_ent``, ``o_mfe_ready``,
  ``o_mres_valid``, ``o_mres``; ``i_commit_valid``, ``i_commit_tag``, ``i_kill_valid``,
  ``i_kill_tag``; issue ``i_iss_valid``, ``o_iss_ready``, ``i_iss``; hazards ``o_hz_req[2]``
  (load write, store/index read), ``i_hz_ok[2]``; VRF ``o_rreq[3]`` (store data, old
  destination, index), ``i_rgnt[3]``, ``i_rrsp[3]``; ``i_v0``; ``o_res``, ``i_res_credit``;
  ``i_sb_head``; translation, ordering handshake and AXI4 master as in :doc:`integration`;
  ``o_buserr`` (pip_buserr_t); ``o_idle``.
