Test plan
=========

This document lists what is verified, how, and where. It has one section per verification
level: the top level (``pip_top``), then one section per unit, written by the engineer who
tests that unit. Tests run under ``make test`` (``dv/run_tests.py``) on both configurations with
fixed seeds, from random initial state (``+verilator+rand+reset+2``) and with assertions on.

.. contents::
   :local:
   :depth: 2

Top level
---------

Environment
~~~~~~~~~~~

The top-level environment is class-based SystemVerilog without UVM, one class per file,
built by Verilator. It follows the verification architecture (architecture, section 13).

========================== ===================================================================
folder                     content
========================== ===================================================================
``dv/tb``                  ``tb_harness`` (clock, interfaces, the ``pip_top`` instance connected
                           by name to the ports of :doc:`integration`), the interfaces, and the
                           probes bound into ``pip_wb`` (VRF write channels, write progress,
                           allocation), ``pip_vrf_ctrl`` (VRF read requests) and ``pip_ctrl``
                           (the LSU's bus-error events)
``dv/agents/host``         host agent: items, RVV encoders and FP/integer operand values,
                           directed / constrained-random / Spike-trace programs, driver (the
                           host's side of :doc:`host-interface`), monitor; the scalar
                           arithmetic port's request generator, driver and monitor
``dv/agents/axi``          AXI4 slave agent: sparse memory, responder, protocol monitor
``dv/agents/xlate``        translation agent: page table, MMU responder
``dv/agents/apb``          APB4 requester
``dv/env``                 configuration knobs, scoreboard with the reference model over DPI,
                           coverage, environment, probe monitor
``dv/model``               (besides the reference model) ``pip_model_scalar.cpp`` and
                           ``pip_model_scalar_pkg.sv``: the scalar F/D/M entry point of the model
                           over DPI
``dv/tests/top_vpu``       the bench (``tb_top_vpu``): test classes, ``tests.list``
========================== ===================================================================

One build of ``pip_top`` per configuration serves every top-level test: ``+test=<name>``
selects the test class, and every knob of ``env_cfg`` can be set by a plusarg of the same
name (``+lat_min=``, ``+flush_pm=``, ...). All classes run in one cycle loop: after each rising
edge the monitors report the cycle that ended, then the agents drive the next cycle, so the
order of events within a cycle is the order in which the VPU applies them.

Agents
~~~~~~

Host agent
  The driver dispatches the program in order, commits each entry after its resolution with a
  random delay (``cdly_min`` .. ``cdly_max``), and handles traps as a host does: an
  illegal-instruction trap is flushed with everything younger, which is dispatched again; a
  memory trap at element k is committed as partial, the younger entries are flushed, a page or
  access fault is repaired and the instruction restarts with vstart = k; a misaligned access is
  dropped. A fault-only-first load resolved as TRIM (vl = k) is committed and, by the host rule
  of :doc:`host-interface` ("Resolution"), the younger entries, dispatched with the old vl, are
  flushed and dispatched again with vl = k; so are the following instructions of the program
  that carry the load's vtype and old vl, up to the first one with another vtype or vl (where
  the program set vl again). It flushes random speculative entries (``flush_pm``, including
  unresolved ones and the dispatch tag together with a dispatch, ``flush_disp_pm``) and
  dispatches them again, raises quiesce requests (``quiesce_pm``; and ``quiesce_disp`` times on
  purpose in a cycle in which it offers a dispatch, then held until the acknowledge: if the
  dispatch of that cycle is accepted, that instruction must have completed when
  ``o_quiesce_ack`` rises), performs scalar loads and stores through the
  ordering handshake (``w_scalar``), with ``i_ord_tag`` = the youngest dispatched instruction,
  and hands the program's scalar F, D and M instructions, at their place in program order, to
  the scalar arithmetic port's driver without holding up vector dispatch. A test may ask for one
  directed flush (``directed_flush``): a chosen instruction is never committed, is flushed a
  given number of cycles after its dispatch or after its resolution (a host that does not take
  a resolved memory trap, :doc:`host-interface`, "Commit") and is dropped, and the next
  instruction is offered a given number of cycles after the flush. Programs:

  - ``host_rand_seq``: randomized once (knobs), instructions drawn with ``$urandom`` in
    ``post_randomize``. Every VALU operation of ``pip_valu_op_e`` in each of its forms (.vv,
    .vx, .vi, .wv, .wx, .wi, mask-logical, unary), every (SEW, LMUL) pair including fractional
    LMUL, masked and unmasked, random vl (zero, tails, VLMAX), vstart, vma, vta and vxrm;
    vle8..64/vse8..64 at every legal EMUL, vlm/vsm, whole-register loads (1, 2, 4, 8 registers,
    EEW 8..64) and stores; base addresses across page boundaries and occasionally misaligned;
    registers chosen from recent destinations for dependencies. Legality of every candidate
    is taken from the reference model's decoder with the RTL's built classes. A share of
    illegal encodings (reserved funct6, vset*, vill, misaligned register group, an unbuilt
    class, a segment access, vstart >= VLMAX, a non-vector opcode) must resolve as
    illegal-instruction traps. A preamble loads every register from random memory
    (``preamble=1``; ``preamble=2`` fills them with VALU moves instead); a postamble stores every
    register. The shared cluster's instructions come in twelve groups with one weight each:
    integer multiply (``w_imul``: vmul, vmulh, vmulhu, vmulhsu), multiply-add (``w_imacc``),
    widening multiply and multiply-add (``w_iwmul``), vsmul (``w_smul``), divide and remainder
    (``w_idiv``), FP divide and square root (``w_fdiv``: vfdiv, vfrdiv, vfsqrt), FP
    add/sub/rsub/mul, min/max and sign injection (``w_farith``), the eight fused multiply-adds
    (``w_ffma``), widening FP including the .wv/.wf forms (``w_fwide``), compares, vfclass,
    vfmerge, vfmv.v.f and vfmv.s.f (``w_fcmp``), every single-width, widening and narrowing
    conversion including the rtz and rod forms (``w_fcvt``), vfrec7 and vfrsqrt7 (``w_fest``),
    each in its .vv/.vx/.vf forms, masked and unmasked, at every (SEW, LMUL) the decoder
    accepts for it (the operand EMULs come from the model's decoder), with accumulators chosen
    from recent destinations. Programs with cluster instructions draw frm (RNE..RMM) with
    every new vtype; ``p_badfrm`` percent of the cluster's instructions get a reserved frm (5..7),
    which makes those that round illegal. ``.vf`` scalars, and ``p_fpdata`` percent of the data
    region's words (so the preamble and later loads bring them into the VRF), are FP values
    drawn to hit signed zeros, infinities, quiet and signalling NaNs, subnormals, the extreme
    normal numbers, values near 1, integers and ties near the conversion limits, and nearly
    equal pairs; single-precision scalars are NaN-boxed except in ``p_nobox`` percent. Scalar
    F/D/M instructions for the scalar arithmetic port are interleaved with weight ``w_sreq``. A
    requested group that cannot be generated (its class not built) fails the test.
  - ``host_trace_seq``: the committed vector instructions of a Spike trace
    (:doc:`units/programs`) with their traced operands and snapshots; ``S`` records become
    scalar stores applied at their place in program order after the ordering handshake.
  - directed programs built with ``host_seq.add_vec`` and ``host_seq.add_sreq``.

  The monitor reports dispatch handshakes, resolutions, commits, flushes, completions,
  ordering requests and status, and checks the dispatch tag sequence.

Scalar arithmetic port (host agent)
  ``host_sreq_gen`` draws requests of the F, D and M computational instructions of a host:
  FP add/sub/mul, sign injection, min/max, compares, fclass and every conversion
  (``sreq_w_fp``), the four fused multiply-adds (``sreq_w_fma``), MUL/MULH/MULHSU/MULHU with
  MULW (``sreq_w_mul``), and DIV/DIVU/REM/REMU with their W forms, FDIV and FSQRT
  (``sreq_w_div``), in single or double format, with rounding modes RNE..RMM and operands from
  the same value generator (single precision NaN-boxed except in ``p_nobox`` percent, integer
  operands with zeros, all ones and the extreme 32/64-bit values). ``host_sreq_driver`` offers
  them in order after random valid gaps (``sreq_gap_pct``), each with a random id that is not
  outstanding, holds a request until the handshake or withdraws it (``sreq_drop_pm``, a
  squashed instruction) and offers it again later; it frees an id in the cycle after its
  response and forgets its requests on reset; a request not accepted within ``sreq_timeout``
  cycles is an error. ``host_sreq_monitor`` checks the port (see the scoreboard).

AXI4 slave agent
  Sparse byte memory. Per-burst latency random in ``lat_min`` .. ``lat_max`` (fixed with
  ``+lat=``) from the address handshake to the first read beat or to the write response;
  bursts of different IDs returned in random order (``reorder``), read beats of different IDs
  interleaved (``interleave``); random AR/AW/W ready (``*_ready_pct``); SLVERR/DECERR on address
  ranges placed at random on whole beats (``err_ranges``): an errored read beat carries random
  data, an errored write byte is not written. Checks: payload stable and valid held until
  ready (AR, AW, W), INCR bursts of at most 16 beats within a 4 KiB page and within the bus
  width, AxLOCK/AxQOS 0, AxPROT data and non-secure, AxCACHE from the page attributes, WSTRB
  inside the beat's byte lanes, WLAST on the last beat, RREADY and BREADY always high, no ARID
  reused while a read of that ID is outstanding.

Translation agent
  Page table: identity by default, a random permutation of the data region's pages
  (``remap``), device pages (``device_pages``), a cacheable attribute, and page or access faults
  per page and direction (``fault_pages``; with faults, also a load page fault on the second of
  two pages above the data region, kept for fault-only-first segment loads to trim at).
  Requests accepted with random ready, answered in
  order at most once per cycle after a random delay; more than ``XLATE_OUTSTANDING`` accepted
  requests without a response is an error.

APB4 agent
  Setup and access phases, response and wait cycles recorded per access.

Scoreboard
~~~~~~~~~~

The C++ reference model (:doc:`units/model`) runs over DPI with the decoder's built classes of
this release step. It executes each instruction, with the snapshot it was dispatched with, at
the cycle the host commits it, so it runs over exactly the instructions that execute, in
program order; the model's memory and page state are the agents' (after a reset the model is
re-synchronized from the AXI memory). Checked:

- every resolution of an entry that is committed, or flushed as the oldest entry: kind,
  cause, tval, element index (resolutions must also come in order);
- every VRF write of the writeback channels (probe bound into ``pip_wb``; the scoreboard entry
  of each write comes from the write progress and is mapped to its instruction by the
  allocation broadcast): the data bits [63:0] of each written lane word equal the model's value
  of that word after that instruction; the codeword has a zero SECDED syndrome (the code of
  ``pip_secded_pkg`` implemented independently); a lane that is not written already holds the
  model's value; only words the model writes are written, and each once;
- completions in order, with partial, fflags, vxsat and the scalar result, after every word the
  model wrote; issue in order;
- bus errors (probe bound into ``pip_ctrl``, the LSU's event to the control block): every
  committed instruction that the model reports with a bus error reports exactly one event, at
  most 8 cycles after its completion, with the model's response, direction and address (the
  bus-error address of :doc:`registers`, ``BUS_ADDR``: the physical address of the first byte of
  the instruction's first errored active body element, in element order) and its PC; an event
  for no such instruction is an error (events are matched to the oldest waiting instruction
  with their PC; the model's response, direction and address are kept at commit, as the event
  may come after the completion, when the model's result is released). A store's errored
  element is one of an errored burst (a B response covers the whole burst,
  :doc:`units/lsu`, "Errors"), which the model does not know: the AXI monitor
  keeps every errored B response of a burst with a strobed byte (W beats to AWs in order, B to
  the oldest write of its ID), and the expected response and address are those of the store's
  own first errored response (arrival order): that response, and the store's first active body
  element (the model's element addresses, element order) with a byte strobed in that burst;
- write attribution: every write burst, once its W beats are sent, is given in AW order to the
  oldest committed store whose active body element bytes (the model's) are not all strobed yet;
  each of its strobed bytes must be one of those bytes still to be written (counted per
  element, so elements that overlap are each written once), and a store's bursts end when all
  its element bytes are strobed. The LSU writes stores in program order and strobes exactly
  their active elements (:doc:`units/lsu`, "Store back end"), so this gives each burst to the
  store that issued it from what the ports show, not from address overlap; a strobed byte of
  no such element, a burst with no store left to take it, and a store whose element bytes were
  never all strobed by the end of the test are errors;
- ``o_mem_idle`` never high while a vector memory instruction is in flight or an AXI or
  translation transaction is outstanding; ``o_quiesce_ack`` only after a request, with nothing in
  the IB, executing or outstanding; ``o_disp_ready`` low during a quiesce request;
- ordering handshake: a scalar load is released only when every older vector store is
  committed, completed and acknowledged; a scalar store also only when no vector read is
  outstanding; and the release comes at most 2 cycles after the access may proceed;
- at the end: every word of the VRF against the model, and every byte of every memory page
  that either side holds (the final memory image);
- scalar arithmetic port (``host_sreq_monitor``): every accepted request is recorded under its
  id (an id accepted while outstanding is an error); every response must carry an outstanding
  id (any order, one per request) and its result and fflags must equal those of the model's
  scalar entry point (``pip_model_scalar``, built on the model's FP library with the RISC-V
  "F", "D" and "M" rules: NaN-boxed single-precision inputs and results, sign-extended W
  forms, saturating conversions, fclass, the M results of division by zero and overflow), so
  no vector flag can reach a scalar response; vector completions are compared with the vector
  model only, so no scalar flag can reach a vector instruction; no response may come for a
  request made before a reset; every request must be answered within ``sreq_timeout`` cycles
  and by the end of the test. A request of a pipelined unit must be answered within
  ``sreq_lat_max`` (9) cycles of its handshake. A divide or square root must be answered within
  its bound (``check_div_bound``), derived from :doc:`units/cluster` ("Scalar port": input
  register, lane 0's divider scalar port, the divider's result taken in a cycle without a
  pipelined result, output register) and :doc:`units/div` ("Scalar interleaving": the
  result at most ``a + 7 + d_s + max(d_v, 2)`` cycles after the divider's request handshake in
  cycle a, behind the vector element in progress): response cycle <= start + 9 + d_s + 32 + k,
  with start the request's handshake or the previous divide's response, whichever is later
  (the divider's scalar side takes one operation at a time), d_s the largest digit count of its
  operation and width (integer 32, W forms 16, FP32 13, FP64 divide 28, FP64 square root 27),
  32 the largest vector element (integer SEW 64), and k the pipelined-unit responses since
  start (each may take the output register first). The latency of every answered request is
  kept for the benchmarks.

Agnostic elements are written as all ones by the project's documented choice, so every
comparison is exact.

Coverage
~~~~~~~~

``coverage`` samples every committed instruction (Verilator ``--coverage-user``, plain crosses;
the data goes to the test's coverage data file, see "Coverage" below): operation (the 57 VALU
operations, 13 memory access kinds (unit-stride, mask and whole-register loads and stores,
strided, indexed-unordered and indexed-ordered loads and stores, fault-only-first loads), the
23 ARITH1 operations of ``pip_mul_op_e``, the 56 ARITH2 operations of ``pip_fp_op_e`` and the
33 PERM operations of ``pip_perm_op_e``), SEW, LMUL (seven values), vma, vta, masked,
vstart != 0, hazard distance (1..8 instructions, or none) and its kind (RAW, WAW, WAR); crosses
operation x SEW, operation x LMUL, SEW x LMUL, vma x vta x masked, operation x masked,
operation x vstart, distance x kind. ``host_sreq_monitor`` covers the answered scalar requests:
operation (29), format, rounding mode, each of the five flags, and the crosses operation x
format and operation x rounding mode. ``seg_coverage`` covers the committed segment accesses
(see "Segment accesses" below). The bins that no test hits are listed with their reasons in
"Cover-point bins not hit" below.

Tests
~~~~~

``dv/tests/top_vpu/tests.list``; every test runs on both configurations unless noted.

================ ==================================================================================
test             stimulus
================ ==================================================================================
directed         vle/vadd.vv/vadd.vx/vadd.vi/vse at every SEW for LMUL 1, 4 and 1/2 (tail), and a
                 masked vadd under a loaded v0; the stored sums are also checked against an
                 independent computation from the input bytes
rand_s1, rand_s2 constrained-random programs (300 and 600 instructions), default knobs
rand_valu        mostly VALU, vstart != 0 in a quarter of the instructions
rand_mem         mostly loads and stores, 40 % across page boundaries
axi_latency_bp   latency 40..200, ready backpressure on AR/AW/W, reordering and interleaving
axi_fixed_bp     fixed 40-cycle latency, heavy backpressure, in-order returns
axi_errors       16 random SLVERR/DECERR ranges of 1 to 16 beats (``err_beats``) under a
                 load/store-heavy program; fails unless the scoreboard checked a store's
                 bus-error event whose address, the first active element of the errored
                 burst, is not the burst's AWADDR (``need=store_buserr``), so that the
                 address check tells the two apart
xlate_faults     faults on 8 random pages (precise traps, partial execution, restart), remapped
                 pages, a slow back-pressured MMU, mostly loads, 40 % of the accesses across a
                 page boundary (so that loads trap at k > vstart after writing earlier elements)
xlate_device     device (non-idempotent) pages, non-cacheable attribute
flush_random     random flushes of speculative entries, dispatch in the flush cycle, long commit
                 delays
illegal          a quarter of the program illegal encodings
reset_traffic    three resets asserted under traffic; the run must then complete cleanly
ordering         scalar loads and stores through the ordering handshake
quiesce          random quiesce requests
quiesce_disp     20 quiesce requests raised in a cycle in which the host offers a dispatch that
                 the VPU accepts (fails with fewer): the acknowledge only after that instruction
                 completed (host driver) with nothing in the IB or executing (scoreboard), no
                 dispatch while the request is held, the rest of the program after the release
ctrl             the control block through the APB4 agent (:doc:`units/ctrl`, :doc:`registers`):
                 ID, VERSION, CONFIG0/1 against the configuration package and the reset values,
                 zero wait states; PSLVERR with PRDATA 0 on reads and writes of 24 unmapped
                 addresses (10 fixed, 14 random), the writes changing nothing; a 120-instruction
                 random program, then INSN_RETIRED = the scoreboard's completions and EG_WRITES =
                 its VRF EG writes (again at the end); a single-bit EINJ injection (random lane,
                 data bit) into a word written by vadd.vi and read by a second one: EINJ.ARM
                 cleared, ECC_CE_CNT + 1, ECC_CE_LOG lane, word and syndrome (scoreboard's
                 independent SECDED code), INT_STATUS.ECC_CE, ``o_irq`` and the W1C clear; the
                 same for a double-bit injection (two data bits, ECC_UE_*): the data is used as
                 read, so the test writes the corrupted word into the model before the reading
                 instruction (the scoreboard then expects the corrupted result) and rewrites the
                 word afterwards; QUIESCE.REQ: ``o_disp_ready`` low and no dispatch for 60 cycles,
                 QUIESCE reads REQ and ACK, after the clear the held 6 instructions run and ACK
                 reads 0; RD_LAT_HIST against the bench's own histogram of the AXI handshakes
                 after the random program, after three phases of loads at slave latencies
                 1..40, 100..300 and 1030..1100 (saturation), and after two phases per bucket
                 bound B (16, 32, 64, 96, 128, 192, 256): one one-burst load measured at
                 exactly B - 1 cycles, then one at exactly B (the slave's latency setting for
                 a measured latency calibrated by a first burst), so a bound one cycle off in
                 either direction moves one burst into the neighbouring bucket; a phase whose
                 burst is not measured at its latency fails, and every bucket is reached by
                 construction
directed_fp      every ARITH1 and ARITH2 instruction once (93 in all: FP add/sub/rsub/mul, min/max,
                 sign injection, the eight fused forms, widening forms with .wv/.wf, compares,
                 vfclass, vfmerge, vfmv.v.f, vfmv.s.f, every conversion, vfrec7, vfrsqrt7, vfdiv,
                 vfrdiv, vfsqrt at FP32 and some at FP64; integer multiply, multiply-add,
                 widening, vsmul, divide and remainder at every SEW) on registers loaded with
                 listed FP special values and integers with zero divisors, frm stepping through
                 RNE..RMM, some masked or with a tail or vstart; 13 scalar requests (NaN-boxing,
                 divw overflow, remu by zero, fdiv by zero, fsqrt of a negative, a subnormal
                 fcvt.s.d, ...). The log names every instruction with its program position; an
                 instruction the decoder does not accept fails the test
fred_noact       vfredmin.vs and vfredmax.vs without an active element, checked against the
                 values of RISC-V "V" Vector Extension 1.0 written in the test, not only against
                 the model: at SEW 32 and 64, LMUL 1, with vs1[0] a quiet NaN (all ones) or a
                 signalling NaN (0x7f800001, 0x7ff0000000000001): masked under v0 = 0 (vmv.v.i),
                 vl = min(4, VLMAX), tail undisturbed and agnostic: vd[0] = vs1[0] bit for bit
                 and fflags 0 (section 14.3, max and min reductions); vl = 0: vd unchanged and
                 fflags 0 (section 14); control with element 0 active (vl = 1, vs2 = 1.0):
                 vd[0] = 1.0, fflags NV for the signalling NaN only. Every destination is loaded
                 with random data before and stored after; tail elements must hold their old
                 values (undisturbed) or their old values or all ones (agnostic)
rand_mul         integer multiply, multiply-add, widening and vsmul with VALU and memory work,
                 vstart != 0 in a fifth of the instructions
rand_div         integer divide/remainder, vfdiv, vfrdiv and vfsqrt (200 instructions)
rand_fp          every ARITH2 group, 40 % of the data words FP special values, random frm
illegal_frm      FP instructions of every group with a reserved frm in 30 % of them: those that
                 round must resolve as illegal-instruction traps, the others execute
rand_sreq        scalar F/D/M requests (30 % of the program) interleaved with vector FMA,
                 FP and multiply-add work, offers withdrawn at random
rand_cluster_mix every cluster group, scalar requests, AXI ready backpressure and interleaving,
                 random flushes with dispatch in the flush cycle, long commit delays (500
                 instructions)
rand_cluster\_   three resets under cluster and scalar-port traffic (requests outstanding at a
reset            reset must never be answered)
rand_perm,       permute and reduction instructions (every PERM operation, SEW, LMUL, masks,
rand_perm_mix    vstart, policies; producers placed right before to chain into PERM); the mix
                 adds memory, cluster work, flushes and AXI backpressure
perm_ecc         a chained slide reading a group still being written, with a single-bit error
                 injected on that operand: result against the model (corrected data), ECC
                 counters, log and interrupt
rand_stride,     strided (strides 0, +-EEW multiples, page per element, large, misaligned),
rand_fof,        fault-only-first (faults at element 0 and at k > 0) and indexed (index
rand_index,      patterns with duplicates, misaligned) loads and stores; rand_elem_mix adds xlate
rand_elem_mix    faults, AXI errors, latency 40..200 and flushes and fails if a configured trap or
                 trim never happened
rand_fof_flush   the host rule after a TRIM (younger instructions flushed and dispatched again
                 with the trimmed vl) under random flushes, a slow back-pressured MMU and faults
                 on 12 pages; fails when three or more trims happened and none had younger
                 instructions in flight that took the trimmed vl (any rand_elem test does)
clkgate          lane and cluster-unit clock gates (:doc:`units/ctrl`, "Lane clock gates";
                 :doc:`registers`, "Lane clock gating"), gated clocks counted by probes bound
                 into ``pip_lane`` and ``pip_cluster_lane``: after reset LANE_CG reads EN = 0xFF
                 and OFF = every lane; in idle phases (after reset and after programs, no
                 quiesce) no lane or unit clock edge in 200 cycles and OFF = every lane; scalar
                 requests only: lane 0 clocked, no other lane or unit; a random program with
                 multiply, divide and FP work: every lane clocked, every result checked; every
                 cycle: a lane is clocked in the cycle after a dispatch offer, an offer to the
                 gated idle block is accepted at once (outside a quiesce), no unit of a gated
                 lane is clocked; LANE_CG.EN with random bits cleared: those lanes clocked in
                 every idle cycle, the others gated, OFF matching; two quiesce rounds: every lane
                 gated while quiesced with nothing offered, scalar requests open lane 0 alone,
                 an offered program opens the lanes but is not dispatched, and after the release
                 it stores every register (VRF kept); a random pin quiesce under traffic with
                 scalar requests; CG_LANE_GATED and CG_UNIT_GATED after every phase: their
                 increase since a first read equals the bench's count of gated lane and unit
                 cycles over the same cycles (each read's access cycle minus 2); INSN_RETIRED,
                 EG_WRITES and RD_LAT_HIST at the end
cg_flush,        lane clock gates around a killed indexed load (:doc:`units/ctrl`, "Lane clock
cg_flush_trap    gates"; :doc:`host-interface`, "Commit", "Flush"): from the idle VPU with every
                 lane gated (no lane clock edge in 4 cycles, reached within 200 idle cycles or
                 the point fails), vluxei32.v v8, (a0), v16 at SEW 32, LMUL 1 and 4, is
                 dispatched and never committed; ``cg_flush`` flushes it 4 to 16 cycles after
                 its dispatch, ``cg_flush_trap`` gives one element (k > 0) a page whose load
                 translation faults and flushes the instruction 1 to 6 cycles after its trap
                 resolution (the host does not take the trap); the next instruction, vadd.vv
                 v12, v16, v20 or vluxei32.v v12, (a0), v16, is dispatched exactly 2 or 3 cycles
                 after the flush; every combination runs (104 and 48 points). Checked:
                 ``pip_lane``'s assertions (``a_gated_no_vrf_access``), the following
                 instructions' VRF writes and completions against the model, and the stimulus
                 (flush distance, dispatch gap, a trap resolution before the flush)
mbist            the MBIST port (:doc:`integration`, "Ports"), driven through ``tb_mbist_if``
                 (the harness holds it idle for every other test), after reset and the VRF's
                 init, over every RAM select: VRF banks (lane * 4 + bank, bits [71:0]), the read
                 data buffer, the five result queue bodies (row and slice bit as the
                 integration specification gives, writes repeated over the body word); every
                 row of every RAM written with unique data, one write to every unmapped select,
                 every row and slice read back (no access reached another RAM); a march C- per
                 RAM over two backgrounds, every slice read; 400 back-to-back reads of random
                 RAMs, rows and slices; every read checked in the cycle after it against the
                 bench's model; a reset at the end (Sensor-Hub: 14 RAM selects, 1,170 writes,
                 1,464 reads checked). What an unmapped select reads is not specified: not
                 checked
scan             scan shift (:doc:`integration`, "DFT"; :doc:`units/common`, "RAM wrappers"),
                 scan enable driven through ``tb_mbist_if`` (held low for every other test):
                 every vector register loaded (vle64.v, LMUL 8); every VRF word read through the
                 MBIST port, its data bits the loaded bytes of its register, EG and lane and its
                 check bits a valid code (zero syndrome); every row of the read data buffer and
                 of the result queue bodies written with unique data; with every lane gated,
                 scan enable high for 6 cycles with MBIST writes of other data to two VRF banks,
                 the read data buffer and a result queue body in 4 of them; every lane and
                 cluster-unit clock rises at each of the 6 edges; afterwards every row and
                 slice of every RAM reads its contents of before the shift; then a reset and a
                 short program checked against the model. An assertion that fires fails the
                 test
cover            stimulus for the cover points: every VALU and cluster table row of the random
                 generator in each form at every legal SEW and LMUL, masking and vstart != 0
                 alternating (host_cover_seq); every scalar-port operation in both formats and
                 every rounding mode; then 300 random instructions, mostly indexed, strided and
                 fault-only-first accesses and permutes, with vstart != 0 in 40 % of them
rand_index_lmul  indexed loads and stores (60 % of 500 instructions) at every SEW and LMUL, a
                 third with vstart != 0 (cover points of indexed accesses with LMUL and vstart)
trace_<program>  Spike traces of every program of dv/tests/cases (``make traces`` first): the
                 kernels fir, fir32, conv, matrix, fft, fft32, sigconv, variance and the programs
                 ldst_unit, ldst_fof, ldst_stride_index, int_arith, fp_arith, perm; every VRF write
                 against the model, the final memory against the model and Spike's image, a
                 traced instruction of a class not built fails the test; each prints its cycle
                 count
bench_vadd       Edge-DSP only: back-to-back independent vadd.vv, SEW 32, LMUL 4, operands
                 resident: EG micro-ops per cycle in steady state, target 1.0
bench_vle        Edge-DSP only: back-to-back vle32.v at LMUL 8, fixed 40-cycle memory: R busy
                 cycles / cycles in steady state, target >= 0.85
bench_chain,     Edge-DSP only: chained vle32.v/<consumer>/vse32.v loop at LMUL 8, 40-cycle
bench_chain_vadd memory (write responses 40 cycles after the last W beat, loads and stores on
bench_chain_vmul pages that do not overlap), the consumer in each arithmetic channel: vfmul.vf
                 (ARITH2, bench_chain), vadd.vx (ARITH0), vmul.vx (ARITH1): loaded EGs per cycle
                 over the port bound (one EG per cycle and direction, from the stores'
                 completions), target >= 0.75; the
                 dependent start over every steady-state iteration (4 .. 27 of 32), whenever the
                 consumer was issued: largest number of cycles from the load's first EG VRF write
                 to the consumer's first operand read request of that EG (writeback and VRF
                 read-request probes), target <= 3
bench_perm       Edge-DSP only: 16 back-to-back independent instructions per operation, SEW 32,
                 vl = VLMAX, operands resident; EG per cycle from the completions of instructions
                 3 .. 12: vslidedown.vx, vslideup.vx, vslide1up.vx, vslide1down.vx at LMUL 8
                 (destination EGs, target >= 0.9); vcompress.vm at LMUL 8, tail agnostic and tail
                 undisturbed (source EGs, target >= 0.5); vrgather.vv at LMUL 1 (destination EGs,
                 target the rate of :doc:`units/perm`, "Read rate": n x (1 + NSRC) steps for n
                 destination EGs, 1 / (1 + EGS_PER_REG) = 0.333 at Edge-DSP)
bench_red        Edge-DSP only: reductions one at a time into an idle VPU, v8..v15 loaded with
                 FP32 values of nearby magnitudes and random signs; largest of 4 runs of the
                 cycles from issue (allocation broadcast) to the VRF write of the result:
                 vfredusum.vs FP32 LMUL 8 vl 128 (target <= 80), vfredosum.vs the same shape
                 (cycles per element, target <= 5), vredsum.vs SEW 32 LMUL 8 vl = VLMAX (target
                 <= 32)
bench_stride     Edge-DSP only: 12 back-to-back vlse32.v, then 12 vsse32.v, LMUL 8, vl = VLMAX,
                 stride 8 bytes, each on its own 1 KiB block, fixed 40-cycle memory: elements per
                 cycle from the completions of instructions 2 .. 9, target >= 3 each (port bound 4)
bench_index      Edge-DSP only: 12 back-to-back vluxei32.v, then 12 vsuxei32.v, data LMUL 4, SEW
                 32, 64 random word-aligned indices inside one 4 KiB page, fixed 40-cycle memory:
                 elements per cycle from the completions of instructions 2 .. 9, target >= 0.5
                 each; 8 pairs of vand.vx (ARITH0, writes the index register) and a vluxei32.v
                 that reads it: largest number of cycles, over pairs 1 .. 7, from the writer's
                 first EG write of the index register to the first LSU index read request of that
                 EG (the index reads name no scoreboard entry, so the first request of that word
                 after the write is taken), target <= 3
bench_vfmacc     Edge-DSP only: back-to-back independent vfmacc.vv, FP32, LMUL 4, operands
                 resident, every operand group starting in bank 0: FP32 FMAs per cycle in steady
                 state (EG writes x DLEN/32 over the cycles), target >= 7
bench_sfma       Edge-DSP only: host fmadd.d requests, one at a time, while a stream of 160
                 vfmacc.vv keeps ARITH2 busy: largest number of cycles from a request's handshake
                 to its response over the requests in the stream's steady state (at least 40),
                 target <= 9
bench_bank       Edge-DSP only: back-to-back vmacc.vv (ARITH1), then vfmacc.vv (ARITH2), SEW 32,
                 LMUL 4, vs2, vs1 and vd all starting in bank 0: bank-conflict cycles per EG
                 micro-op from the control block's BANK_CONFLICTS counter (read through APB
                 before and after each phase), target the start-up skew only, over the phase's
                 micro-ops. The bar is derived from :doc:`units/vrf` ("Requester queues"), not
                 measured: S operand streams that start in one bank from idle lose S - 1
                 requests in their first cycle, S - 2 in the next and so on, S (S - 1) / 2 in
                 all, and then run conflict-free across instruction boundaries as long as each
                 operand queue holds ``VRF_RD_LAT + 2 + (S - 1)`` entries (``pip_seq``'s
                 ``OPQ_DEPTH = VRF_RD_LAT + 4`` covers S = 3); vmacc.vv and vfmacc.vv have S = 3
                 (vs2, vs1, vd), so 3 lost requests per phase, 3 / 384 = 0.0078 per micro-op
                 at Edge-DSP; EG micro-ops per cycle in
                 steady state, target 1.0; the counter must equal the VRF read-request probe's
                 own count of requests lost to a same-bank grant
lsu_idle         memory idle and quiesce after a masked strided segment store without an active
                 segment (``test_lsu_idle``; :doc:`host-interface`, "Memory idle", "Quiesce"):
                 sixteen rounds, each 0 .. 7 unit-stride loads (they shift the LSU queue entries)
                 and then once (three times back to back in every fourth round, where a later
                 copy's store can hide the defect of the one before) a masked ``vssseg8e64.v`` of
                 two inactive segments, a masked ``vlseg2e32ff.v`` with vstart = vl, masked
                 ``vluxei16.v`` and ``vle64.v``, ``vle32ff.v``, ``vsm.v``, ``vlse8.v`` at
                 stride -2, all at one address, and a page-crossing ``vle64ff.v`` (memory latency 2
                 .. 30, commits at once); four rounds at each base offset of 0, 8, 16 and 24 bytes
                 past a 32-byte boundary (every 8-byte offset within a data beat of either
                 configuration; the page-crossing load keeps its place); after each round, with
                 nothing outstanding, ``o_mem_idle`` high within 64 cycles and a quiesce request
                 acknowledged within 64 cycles (the test's liveness bound; the specification gives
                 only the earliest cycle); the test prints per offset the rounds with any error
lsu_stcpl        stores complete only after their data reads and writes (``test_lsu_stcpl``;
                 :doc:`host-interface`, "Completion"): eight rounds, each 0 .. 7 unit-stride loads
                 and then twice, back to back, a masked ``vssseg8e64.v`` without an active segment
                 followed by a dense ``vsse64.v`` and two loads (four the second time), and
                 ``vmandn.mm``, a masked ``vssseg7e64.v`` without an active segment, a stride-0
                 ``vsse16.v``, ``vlseg3e8.v``, ``vle16.v``, ``vluxei16.v``, ``vs1r.v``,
                 ``vle32.v v0`` and a masked ``vle8ff.v``, the loads and segment stores at one
                 address, then masked ``vssseg8e64.v`` (vl 1 and 2, stride 64 and 0x100) each
                 followed at once by a ``vsse64.v`` (memory latency 2 .. 30); two rounds at each
                 base offset of 0, 8, 16 and 24 bytes past a 32-byte boundary (every 8-byte offset
                 within a data beat of either configuration); the test's own AW/W monitor and
                 store-data grant monitor (``RQ_LSU_ST``) check at every store completion that
                 every byte of the model's active elements was strobed between commit and
                 completion and that an unmasked store was granted every VRF word of its body; the
                 test prints per offset the rounds with any error and the stores that completed
                 early
lsu_stop         a check walk stopped in its second pass against a translation response
                 (``test_lsu_stop``; :doc:`host-interface`, "Resolution", "Commit";
                 :doc:`units/lsu`, "Check walk", "Element address generator"): ``vmv.v.i v0, 15``,
                 then a masked ``vsse8.v``, ``vssseg8e8.v``, ``vlse8.v`` or ``vsuxei32.v`` (SEW 32,
                 vl 4, stride 0x52000) whose elements 1 and 2 lie on faulting pages; the host
                 commits each trap, repairs the page and restarts the access with vstart = k;
                 swept over 0 .. 3 VALU instructions before and 0 .. 1 after the v0 write and MMU
                 latencies 1 .. 4 (128 cases, memory latency 10); each case must end within 2,000
                 cycles (every resolution, commit and completion) and must trap; a hung case is
                 reported and the VPU reset; the test prints its first-trap resolutions by cycles
                 after the last translation response
lsu_lerr         the bus-error log of masked strided loads with element 0 inactive
                 (``test_lsu_lerr``; :doc:`units/lsu`, "Errors"; :doc:`registers`): every read of
                 one page answers SLVERR; ``vmv.v.x v0`` with the mask byte m, ``vlse8.v v8`` (e8,
                 vl 8) at page offset o and stride s, then ``vle8.v`` on another page; m of 02 04
                 0a 10 20 40 80 aa, s of 1 2 4 8 16 32 (the dense class up to DLEN/8 bytes) and 3,
                 o of 64 65 69 (168 cases, memory latency 20, the log re-armed through
                 ERR_CTRL.BUS_LOG_CLR before each); each case must end within 3,000 cycles, then
                 BUS_LOG.VALID 1, WRITE 0, RESP 2 and BUS_ADDR the physical address of the first
                 active element, computed from the specification (the scoreboard also checks the
                 event against the model)
lsu_tagreuse     the ordering handshake for an instruction that reuses the tag of a completed load
                 whose LSU queue entry is still held behind a store waiting for its write
                 responses (``test_lsu_tagreuse``; :doc:`host-interface`, "Instruction tags",
                 "Ordering handshake"; :doc:`units/lsu`, "Scalar ordering handshake"): read data
                 40 cycles after each AR handshake, each write response 120 cycles (``_w200``:
                 200) after its burst's last W beat, translation answered in one cycle; e32 m1
                 at VLMAX, ``vse32.v`` S1, ``vle32.v`` L (it completes while S1 waits for its
                 write response), 2 * IB_DEPTH - 1 ``vadd.vv``, then the new instruction with
                 L's tag, a ``vse32.v`` (``st_*``) or a ``vle32.v`` of a device page (``ld_*``,
                 read only after its commit), left uncommitted for 270 cycles after its
                 resolution, and a scalar load (``*_ld``) or store (``*_st``) with its tag, held
                 until ready; the test's own AXI and host-port monitor gives the cycle of the B
                 response that acknowledged each store's last byte and of the R beat that brought
                 each load's last byte: the handshake must come after S1's and a new store's last
                 B and, for a scalar store, after L's and a new load's last R, and at most 3
                 cycles after the last of them (:doc:`units/lsu`'s timing); the test checks and
                 prints that its sequence made the case (the new instruction has L's tag, L
                 completed and the new instruction was dispatched before S1's last B, the request
                 was presented while the new instruction was uncommitted). ``lsu_tagreuse_cmt``:
                 the new store committed at once, before S1's last B. ``lsu_tagreuse_kill_*``
                 (``test_lsu_tagreuse_kill``; :doc:`units/lsu`, "Tags"): the new instruction is
                 killed 8 cycles after its dispatch, before S1's last B, and the next one
                 (another page) dispatched 2 cycles later with the same tag; the killed one
                 writes nothing, and the handshake is checked as above for the next one;
                 ``lsu_tagreuse_kill0_*``: no next one, the scalar access comes after the flush
                 with the tag of the last ``vadd.vv`` and waits for S1's last B (and, a scalar
                 store, L's last R) only.
                 ``lsu_tagreuse_s1_*``: one ``vadd.vv`` fewer, so that the new instruction (store
                 with a scalar load; load with a scalar store) reuses the tag of S1 itself,
                 completed and waiting for its write response
================ ==================================================================================

Benchmarks print ``BENCH <name> <figure> target <target>``; a missed target fails the test and
is listed in :doc:`known-issues`. The benchmark memory (``test_bench``) has a fixed 40-cycle
latency and no backpressure: read data 40 cycles after each AR handshake, and each write
response 40 cycles after its burst's last W beat (the slave agent's ``b_after_wlast``; the
other tests count the write response time from the AW handshake, or from the last W beat when
that comes later). The LSU issues a store's AW before its data exists, so a write latency
counted from AW would be hidden behind the data reads and W beats.

The ``lsu_*`` tests on the RTL before the mends of the segment store's end, the stopped element
walker's drain and the load bus-error check (``python3 dv/run_tests.py
--bench top_vpu --test '*/top_vpu/lsu_*'``, both configurations): ``lsu_stop`` fails (31 of 128
cases hang at Sensor-Hub: ``vsse8.v`` and ``vlse8.v`` at MMU latency 1, ``vssseg8e8.v`` and
``vsuxei32.v`` at latency 4; 15 of 128 at Edge-DSP; the first trap resolutions came 0 .. 5 and
0 .. 7 cycles after the last translation response), ``lsu_lerr`` fails (50 of 168 cases hang at
Sensor-Hub, strides 1, 2, 4 and 8; 76 of 168 at Edge-DSP; every case that ended logged the
expected BUS_LOG and BUS_ADDR). ``lsu_idle`` and ``lsu_stcpl`` with their base offset sweep,
run at Sensor-Hub only on that RTL (Edge-DSP not run): ``lsu_idle`` fails (``o_mem_idle``
low past the bound and no quiesce acknowledge in 3 of 4 rounds at offsets 8 and 24, the three
one-copy rounds; 0 of 4 at offsets 0 and 16), ``lsu_stcpl`` fails in its first round at offset
8 (``pip_lsu_ste``'s assertion ``a_grp_dense``; past it, the test reports stores completed with
none of their element bytes written, and ``a_sd_eg``, ``a_sd_eg_grp`` and ``pip_sched_sb``'s
``a_rprog_entry`` fire); the rounds at offset 0 passed. Unswept (every address at a 32-byte
boundary, three copies per round) neither showed the defect. With the three mends merged,
all four passed at both configurations before the sweep; the swept ``lsu_idle`` and
``lsu_stcpl`` pass at Sensor-Hub (16 and 8 rounds, 208 store completions checked; Edge-DSP not
run).

The ``lsu_tagreuse`` tests on the RTL before the mend of the ordering tag table (where every
memory-done load entry of the LSU queue took its tag out of the table in every cycle), both
configurations (``python3 dv/run_tests.py --build-dir build --bench top_vpu --test
'*/top_vpu/lsu_tagreuse*' -j3``): ``st_ld``, ``st_ld_w200``, ``st_st``, ``st_st_w200``,
``ld_st``, ``ld_st_w200``, ``kill_st_ld`` and ``kill_ld_st`` fail at both, every one with the
case made and ``o_ord_ready`` 3 cycles after S1's last B, before the new store's last B or the
new load's last R (``st_ld``: handshake in cycle 173, the new store's last B in 518 at
Edge-DSP; 164 and 492 at Sensor-Hub; ``ld_st``: 173 against the new load's last R in 430 at
Edge-DSP); ``ld_ld`` and ``ld_ld_w200`` (a scalar load does not wait for loads), ``cmt`` (the
new store completes before S1's last B, so the term of completed stores holds the access),
``kill0_*`` and ``s1_*`` pass. With the mend merged, all 15 pass at both configurations.

Segment accesses
~~~~~~~~~~~~~~~~

Written from :doc:`units/lsu` ("Segment accesses (specified, not built)") and rule 8 of
:doc:`units/dec` ("Legality"), before the RTL; expected values come from the reference model,
which executes segments (:doc:`units/model`).

Stimulus. ``host_seg_gen`` (one class, called by ``host_rand_seq`` with weight ``w_seg``) draws
unit-stride, strided, indexed-unordered, indexed-ordered and fault-only-first segment loads and
stores (sub-weights ``sw_unit``, ``sw_stride``, ``sw_index``, ``sw_fof``; ``p_seg_store`` percent
stores) with NF 2 .. 8 and EEW 8 .. 64 in the current random vtype and vl, masked or not, with
random vstart and policies. Addresses: unit-stride spans from ``pick_addr`` (page crossings,
misaligned bases); ``p_seg_edge`` percent placed so that field f of a random segment k starts a
page (f > 0: the segment straddles the boundary), which with faulting pages gives a trap at
segment k after segments [vstart, k) (fault-only-first: a trim to k whole segments). With
faulting pages, some of these placements with vl > vstart + 1 aim at a fault: half of the
fault-only-first ones put segment k > vstart at the start of the environment's kept load fault
(the second of two pages above the data region that no other access touches, the first
readable; a trim takes no trap, so that fault is never repaired) and the segments [vstart, k) on
the readable page, so that they trim; three in four of the strided ones put segment k > vstart
on a data page with a fault of their direction (the environment hands the generator the pages
with a load fault and with a store fault as it builds the translation table) and the segments
[vstart, k) on pages without one, so that they trap at k, as long as no older access trapped
there (a trap repairs its page). The log line ``rand_seg: NF 2..8 ...`` counts the aimed ones.
Strided: dense, spaced, beat, page-sized,
negative, misaligned and (loads only) zero and overlapping strides; indexed: index values
written right before by VALU instructions (random offsets with duplicates, ascending offsets a
power of two at least one segment apart, one offset for all).
``p_seg_illegal`` percent break the segment rule (NF x EMUL above 8, field groups past v31, an
indexed load's field groups over its index group); the model's decoder must call them illegal
and they must trap. Legal draws are emitted only when the built set holds the segment class;
until then the generator emits only the illegal ones and counts the others.

Tests (``top_vpu``, both configurations):

================= =================================================================================
test              stimulus
================= =================================================================================
rand_seg          500 instructions, half of them segment accesses of every kind, vstart in 25 %
rand_seg_unit     unit-stride and fault-only-first segments only, 60 % masked, frequent vtype changes
rand_seg_faults   6 faulting pages (a trap repairs its page), 60 % of the segments at a page edge,
                  remapped pages, slow MMU: traps at segment k > vstart and trims must occur
rand_seg_errors   10 SLVERR/DECERR ranges, AR/AW/W ready 40..50 %, beat interleaving
rand_seg_flush    random flushes with re-dispatch (commit delays up to 30 cycles), device pages
rand_seg_reset    three resets under traffic
rand_seg_illegal  half the segment draws break the segment rule
seg_chain         chaining per field group (``test_seg_chain``), fixed 40-cycle memory: per shape
                  (NF, EMUL) of (4, 2), (2, 4), (8, 1) at SEW 32 and per field group f, a
                  ``vlseg<nf>e32.v`` and a ``vadd.vx`` of field group f (two register sets in
                  turn); the consumer's first read request of EG 0 of field group f at most 3
                  cycles after the load's write of that word, and before the load's last write
                  whenever that word is written more than 3 cycles before it (a counter)
seg_chain_strided the same with ``vlsseg<nf>e32.v`` (stride NF x 4 + DLEN/8 bytes)
seg_chain_indexed the same with ``vluxseg<nf>ei32.v`` (index register v28 from ``vid.v``,
                  ``vsll.vi``)
bench_seg         Edge-DSP only, fixed 40-cycle memory: 48 back-to-back vlseg4e32.v at LMUL 1 on
                  consecutive memory (R busy over the read beats from the first to the last
                  eighth, target >= 0.85), then 16 vsseg2e32.v at LMUL 2 of resident registers
                  (W beats per cycle from the completions of records 3 .. 12 over the port bound
                  of one beat per cycle, target >= 0.75)
================= =================================================================================

``test_rand_seg`` counts the resolutions of segment accesses at the host interface (OK, TRIM,
illegal trap, trap at vstart, trap at k > vstart) and fails when a configured scenario did not
happen: with the class built, a kind with a non-zero sub-weight that was never generated, no OK
resolution, and with faulting pages and page-edge placement no trap at k > vstart or no trim;
with ``p_seg_illegal``, no illegal-instruction resolution of an illegal draw. The resolutions are
also counted per kind (unit-stride, strided, indexed, fault-only-first, from the encoding): a
kind whose legal draws were emitted (its class is in the built set) must have executed (OK,
TRIM or a trap at k > vstart), none of its resolutions may be an illegal-instruction trap when
no illegal draw was emitted, and with faulting pages and page-edge placement a strided segment
access must have trapped at k > vstart when strided segments were emitted. So, once the decoder
builds ``SEG_STRIDED`` and ``SEG_INDEXED``, the generator emits strided and indexed segments and
the test expects the model's execution of them, not a trap.

``test_seg_chain`` measures as ``bench_chain`` does (the scoreboard's VRF write and read-request
probes). A consumer that waited for the whole segment load fails the counter; a planted fault
(order keys not rotated) is in "Planted faults (top level)".

Coverage. ``seg_coverage`` (``cg_seg``) samples every committed legal segment access: NF (2 .. 8),
EEW of the fields (the data EEW, SEW, for indexed accesses), kind and direction (nine: unit-stride,
strided, indexed-unordered and indexed-ordered loads and stores, fault-only-first loads), EMUL
of one field group, masked, vstart != 0; crosses NF x EEW x kind (252 bins), NF x EMUL, kind x
masked, kind x vstart. Bin names: ``n[0..6]`` NF 2 .. 8, ``e[0..3]`` EEW 8 .. 64, ``k[0..8]``
the kinds in the order above (unit load, unit store, strided load, strided store, ...,
fault-only-first load), ``m[0..6]`` EMUL 1/8 .. 8 (sampled as log2 EMUL + 3, so that only
non-negative bin values are used). Only instructions that the decoder accepts are sampled
(``coverage::sample`` returns for every instruction the model's decoder, with the RTL's built
set, calls illegal).

Status. Unit-stride and fault-only-first segments are built; strided and indexed segments are
not in the decoder's built set on this tree. Run on this tree (Sensor-Hub ``top_vpu``,
``python3 dv/run_tests.py --build-dir build --config sensor_hub --bench top_vpu --test
'*/top_vpu/seg_chain*' --test '*/top_vpu/rand_seg*'``): the seven ``rand_seg`` tests pass
(``rand_seg``: 95 unit-stride and 41 fault-only-first segment accesses generated, 144 segment
resolutions OK, 27 illegal-instruction traps of illegal draws, 39 strided and 33 indexed legal
draws left out as not built); ``seg_chain`` passes (10 of 10 early starts, dependent start 2
cycles at every field group); ``seg_chain_strided`` and ``seg_chain_indexed`` fail (classes
not built). ``cg_seg`` over the seven ``rand_seg`` runs: ``cp_emul.m[0..5]`` hit, ``m[6]`` and
the ``x_nf_emul`` bins of NF x EMUL > 8 not hit (the bins listed below). Not run: Edge-DSP top
level, ``bench_seg``.

Against branch ``lsuseg`` (merged into a scratch worktree, not committed), Sensor-Hub:
``seg_chain``, ``seg_chain_strided`` and ``seg_chain_indexed`` pass (10 of 10 early starts,
dependent start 2 cycles each), and so do ``rand_seg`` (29 strided and 29 indexed segment
accesses generated and executed), ``rand_seg_unit``, ``rand_seg_errors``, ``rand_seg_flush``,
``rand_seg_reset``, ``rand_seg_illegal``, ``trace_seg_cfir``, ``trace_seg_luma``,
``trace_ldst_seg`` and ``trace_seg_transpose``.

Fault-only-first trims and traps at k. A trim needs a fault-only-first segment load whose
segment k > vstart meets a load fault that no older access has repaired (a trap repairs its
page); with page-edge placements at random data pages, the listed seed of ``rand_seg_faults``
trimmed none at either configuration (0 TRIM among 27 fault-only-first segment loads at Edge-DSP).
With the aimed placements (see "Stimulus") and the environment's kept load fault above the data
region: ``python3 dv/run_tests.py --build-dir build --config edge_dsp --config sensor_hub --bench
top_vpu --test '*/top_vpu/rand_seg_errors' --test '*/top_vpu/rand_seg_faults'``: both tests pass
at both configurations (``rand_seg_faults``: 11 TRIM and 7 traps at k > vstart at Edge-DSP, 10
and 5 at Sensor-Hub); over seeds 1082 .. 8082 (steps of 1000) ``rand_seg_faults`` passes 8 of 8 at
each configuration with 4 to 21 TRIM resolutions per run.

Store bus errors with the write attribution (scoreboard, "write attribution"): ``rand_seg_errors``
passes at both configurations (Edge-DSP: 22 bus-error instructions, 22 events equal to the
model, 1220 write bursts given to their store; the by-address rule it replaced took an older
``vsseg8e16.v``'s errored burst, answered after the commit of a younger ``vssseg2e16.v``, for the
younger store's and failed there). Seed sweep (the binaries of that run, 8 seeds per test at
each configuration, each test's listed seed plus 1000 .. 8000): ``rand_seg``, ``rand_seg_unit``,
``rand_seg_faults``, ``rand_seg_errors``, ``rand_seg_flush``, ``rand_seg_reset``,
``rand_seg_illegal``, ``rand_mem``, ``rand_stride``, ``rand_fof``, ``rand_index_lmul`` pass 8 of 8
at both; ``axi_errors`` 7 and 5 of 8 (Edge-DSP, Sensor-Hub: ``store_buserr`` never made),
``rand_elem_mix`` 5 and 4 (no fault-only-first load trimmed or trapped at element 0),
``rand_fof_flush`` 7 and 8 (no TRIM with younger instructions in flight), ``rand_index`` 8 and 7
(``dup_store`` never made): goals of their own stimulus that those seeds do not reach; each of
these 13 runs fails in the same way with the bench before the write attribution.

Planted fault (a copy of the tree, never committed): ``CLS_BUILT`` with the segment class, so
the decoder accepts segment encodings that the LSU executes as one-field accesses. Sensor-Hub,
``python3 dv/run_tests.py --src-root <copy> --quick-compile --bench top_vpu --test
'*/top_vpu/rand_seg*'``: all seven tests fail (VRF writes of the segment loads against the
model, e.g. ``rand_seg``: v16 EG 0 of a ``vlseg2e32.v``; completions before the model's field
group writes; ``rand_seg_illegal``: a resolution), where the same tests pass on this tree.

Corner cases
~~~~~~~~~~~~

The requirements name five corner cases that would cost a respin. Each is made by a test of
``tests.list`` at both configurations, and a count of the run proves that it happened: the
scoreboard's counts are printed by every test (``corner cases: ...``), and a test lists the
ones it exists for in ``+need=``: it fails when one of them is zero (``test_base::corner_check``).

=========================== ================ ==================================================
corner case                 test             count that proves it (fails the test when zero)
=========================== ================ ==================================================
a flush while that          ``flush_random`` ``flush_load``: loads killed by a flush while an AXI
instruction's loads are     (``+need=        read burst inside their byte range (physical,
still returning             flush_load``)    through the page table) was outstanding
                                             (scoreboard ``n_flush_ld_rd``); their data must
                                             not reach the VRF (every write is checked)
a fault at element k after  ``xlate_faults`` ``partial_write``: partial completions (trap at
earlier elements were       (``+need=        element k > vstart) of instructions that wrote VRF
written                     partial_write``) words before the trap (``n_partial_wr``); nothing at
                                             or past k may change
duplicate indices in an     ``rand_index``   ``dup_store``: committed indexed stores with two
indexed store with          (``+need=        active elements of equal index (from the model's
reordered write responses   dup_store``)     registers at commit) during whose execution the
                                             AXI agent returned a write response before an
                                             older burst's (``n_dup_st_reord``); the final
                                             memory image must equal the model's
a scalar FP op arriving     ``rand_sreq``    ``sreq_mid``: scalar FP responses while an issued
mid-sequence, which must    (``+need=        vector instruction that raises FP flags had not
keep fflags order           sreq_mid``)      completed (``n_sreq_mid``); each scalar response
                                             against the scalar model and each vector
                                             completion against the vector model, so no flag
                                             crosses between them
a chained slide reading a   ``perm_ecc``     ``n_chained``: rounds whose slide read the
group still being written,                   corrupted word after the producer wrote it and
with an ECC correction on                    before its last EG write; the test fails unless
that operand                                 all 8 rounds chained; ECC_CE_CNT grows by the
                                             granted reads of that word
=========================== ================ ==================================================

Results
~~~~~~~

Run: ``python3 dv/run_tests.py --bench top_vpu`` (both configurations, 63 tests), with the
shared cluster integrated (ARITH1, ARITH2 and the scalar port built). 51 passed and 12 failed:

- ``illegal_frm`` at both configurations: an FP instruction that rounds, dispatched with a
  reserved frm (5..7), resolves as OK in the RTL, where the model (and the shared cluster
  specification, "Floating point") expect an illegal-instruction trap; the FMA's own
  assertion on its rounding mode (``a_frm_range`` in ``pip_fma``) then fires. The decoder does
  not look at frm, and the decoder specification's legality rules do not list it. Smallest
  case seen: vfmacc.vv v8, v4, v24, v0.t at SEW 32, LMUL 1, vl 16, frm 7.
- the ten trace tests: the traces were built with ``make traces`` into a private folder and
  the runner looks for them in ``build/kernels``; run on the same binaries with
  ``+trace=<folder>/<config>/<program>``, all ten pass (fir 136 / 544 instructions, fir32 260 /
  1040, conv 420 / 1050, int_arith 5050 and ldst_unit 784 at Edge-DSP / Sensor-Hub, each with
  at most one instruction of an unbuilt class dropped).
- ``edge_dsp/top_vpu/bench_chain`` (listed in :doc:`known-issues`): missed latency target.

The cluster's random tests were also run over extra seeds at Edge-DSP (16 of rand_fp, 16 of
rand_mul, 8 of rand_div, 12 of rand_cluster_mix without scalar requests, 8 of
rand_cluster_reset, 12 with every group and 60 % masking, 24 scalar-heavy ones with withdrawn
offers and no valid gaps) and 16 scalar-heavy seeds at Sensor-Hub: all passed. The largest
latency of a pipelined-unit scalar request seen in any of them is 9 cycles; of a divide or
square root, 101 cycles. Benchmarks at Edge-DSP:

================================================ ========== ==========
figure                                           measured   target
================================================ ========== ==========
vadd.vv LMUL 4, EG micro-ops per cycle           1.000      >= 1.0
vle32 LMUL 8, 40-cycle memory, R busy fraction   1.000      >= 0.85
chained loop, fraction of the port bound         0.802      >= 0.75
chained loop, first EG write to consumer read    5 cycles   <= 3
vfmacc.vv FP32 LMUL 4, FMAs per cycle            8.000      >= 7
fmadd.d under vfmacc load, largest latency       8 cycles   <= 9
vmacc.vv, bank-conflict cycles per micro-op      0.008      <= 0.008 (3 of 384)
vmacc.vv, EG micro-ops per cycle                 1.000      >= 1.0
vfmacc.vv, bank-conflict cycles per micro-op     0.008      <= 0.008 (3 of 384)
vfmacc.vv, EG micro-ops per cycle                1.000      >= 1.0
================================================ ========== ==========

In ``bench_sfma`` 94 fmadd.d requests fell in the stream's steady state; the vfmacc stream ran
at 7.40 FMAs per cycle while they took their slots. In ``bench_bank`` BANK_CONFLICTS grew by 3
in each phase, equal to the probe's count.

Coverage over the 63 tests of that run (coverage databases of both configurations merged):
every bin of operation (57 VALU, six memory kinds, 23 ARITH1, 56 ARITH2), SEW, LMUL, vma, vta,
masking, vstart and hazard distance and kind; SEW x LMUL 22 of 28 (the 6 others are illegal),
policy 8 of 8, distance x kind 25 of 36 (kind "none" has distance 0 only). Operation x SEW:
VALU 218 of 228, ARITH1 79 of 92 (all legal pairs), ARITH2 95 of 224 (one legal pair short of
96; the other bins are FP below SEW 32, except the widening integer-to-FP and narrowing
FP-to-integer conversions at SEW 16, and widening or narrowing forms at SEW 64). Operation x
masked: VALU 102 of 114, memory 8 of 12, ARITH1 46 of 46, ARITH2 107 of 112 (vfmv.s.f has no
masked form). Operation x vstart: VALU 114 of 114, ARITH1 46 of 46, ARITH2 94 of 112.
Operation x LMUL: VALU 389 of 399, ARITH1 142 of 161, ARITH2 211 of 392 (illegal pairs not
separated). Scalar port: all 29 operations, every flag raised and not raised, operation x
format 50 of 58 (the eight M operations have no format), operation x rounding mode 130 of 145.
With the extra seeds above added, ARITH2 operation x SEW reaches 96, operation x vstart 112 of
112 and the scalar operation x rounding mode 145 of 145.

Throughput benchmarks and the checks added with them
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Run: ``make -k -j8 lint test elab coverage formal mutants`` on the merged tree (all units'
throughput work included), Edge-DSP ``top_vpu`` tests; the figures are the ``BENCH`` lines of
the benchmarks (a missed target fails its test):

======================================================= ========== ==========
figure                                                  measured   target
======================================================= ========== ==========
chain, vfmul.vf consumer: port fraction                 0.941      >= 0.75
chain, vfmul.vf: first EG write to consumer read        2 cycles   <= 3
chain, vadd.vx consumer: port fraction                  0.941      >= 0.75
chain, vadd.vx: first EG write to consumer read         2 cycles   <= 3
chain, vmul.vx consumer: port fraction                  0.941      >= 0.75
chain, vmul.vx: first EG write to consumer read         2 cycles   <= 3
vslidedown.vx LMUL 8, EG per cycle                      0.941      >= 0.9
vslideup.vx LMUL 8, EG per cycle                        0.889      >= 0.9
vslide1up.vx LMUL 8, EG per cycle                       0.941      >= 0.9
vslide1down.vx LMUL 8, EG per cycle                     0.941      >= 0.9
vcompress.vm LMUL 8, tail agnostic, source EG per cycle 0.593      >= 0.5
vcompress.vm LMUL 8, tail undisturbed                   0.400      >= 0.5
vrgather.vv LMUL 1, EG per cycle                        0.333      >= 0.333
vfredusum.vs FP32 LMUL 8 vl 128, issue to result        68 cycles  <= 80
vfredosum.vs same shape, cycles per element             5.102      <= 5
vredsum.vs SEW 32 LMUL 8, issue to result               32 cycles  <= 32
vlse32.v LMUL 8 stride 8 B, elements per cycle          0.558      >= 3
vsse32.v LMUL 8 stride 8 B, elements per cycle          0.186      >= 3
vluxei32.v LMUL 4 one page, elements per cycle          0.263      >= 0.5
vsuxei32.v LMUL 4 one page, elements per cycle          0.141      >= 0.5
index writer's first EG write to first index read       150 cycles <= 3
vmacc.vv / vfmacc.vv bank-conflict cycles per micro-op  0.008      <= 0.008
======================================================= ========== ==========

Before the permute unit's and the writeback's throughput work (main line of the start of this
round): slides 0.667, vcompress 0.372 / 0.267, vfredusum 799 cycles, vfredosum 6.24 per element,
vredsum 37 cycles, and the vmul.vx loop 7 cycles at 0.880 (its consumer was issued after the
load's first write in 6 of 24 iterations).
The earlier figure "not measured" of the vfmul.vf loop came from the read-request probe, which
then reported the requests of ARITH0 only. The index reads start only after the writer retired,
as the LSU does today (listed in :doc:`known-issues`).

Checks of the same run: ``flush_random`` made ``flush_load`` 17 times, ``rand_index``
``dup_store`` 5 times, ``rand_sreq`` ``sreq_mid`` 36 times and checked 12 scalar divides and
square roots against their bound (largest 39 cycles from the start); ``xlate_faults``, run
again on the same simulator with its present knobs (8 fault pages, mostly loads, page
crossings), made ``partial_write`` twice; ``rand_fof_flush`` committed 5 trims, each with younger instructions flushed, and gave
6 instructions the trimmed vl; ``quiesce_disp`` failed with 8 of 20 meetings (the attempt was
then made without looking at the previous cycle's ``o_disp_ready``, since changed) and one
acknowledge reported before an instruction that had been killed as illegal (the driver now
counts a killed instruction as done); ``axi_errors`` fails as expected: the LSU logs the errored
beat's address (for example ``0x8000f000`` where the model gives the element's ``0x8000f006``);
``clkgate`` fails as expected: the lane clocks run while idle.

At Sensor-Hub the tests were run on a simulator built from the same sources with the host
driver's two ``quiesce_disp`` changes (the runner's link of that build failed on a stale archive
list left by a stopped build, so the simulator was linked again with make and each test of
``tests.list`` was run with its plusargs and judged as the runner judges it): ``quiesce_disp``
(20 of 20 meetings), ``rand_fof_flush`` (3 trims, each with younger instructions flushed, 4
instructions given the trimmed vl), ``flush_random`` (``flush_load`` 10), ``xlate_faults``
(``partial_write`` 3), ``rand_index`` (``dup_store`` 3), ``rand_sreq`` (``sreq_mid`` 31, 9 divides
within their bound), ``perm_ecc`` (8 of 8 rounds chained, also at Edge-DSP), ``rand_s1``,
``rand_s2``, ``rand_valu``, ``rand_mem``, ``directed``, ``ctrl``, ``rand_div``, ``rand_perm``,
``rand_cluster_mix``, ``rand_fof``, ``rand_stride``, ``reset_traffic``, ``illegal``, ``quiesce``,
``ordering``, ``axi_latency_bp``, ``axi_fixed_bp``, ``xlate_device``, ``rand_mul``, ``rand_fp``,
``directed_fp``, ``illegal_frm``, ``rand_cluster_reset`` and ``rand_perm_mix`` passed; ``axi_errors`` fails as expected
(an event for a masked load whose errored beat holds no active element, which the new
definition excludes), ``rand_elem_mix`` likewise (a store's AWADDR where the model gives its
first errored element) and ``clkgate`` (lane clocks running while idle). ``quiesce_disp`` was not
run again at Edge-DSP after the driver changes. At Edge-DSP the same simulator as above also
passed ``directed``, ``rand_s1``, ``rand_s2``, ``rand_valu``, ``rand_mem``, ``ctrl``, ``perm_ecc``,
``rand_perm``, ``rand_perm_mix``, ``rand_cluster_mix``, ``rand_cluster_reset``, ``rand_mul``,
``rand_fp``, ``directed_fp``, ``illegal_frm``, ``illegal``, ``reset_traffic``, ``quiesce``,
``ordering``, ``rand_fof``, ``rand_stride``, ``axi_latency_bp``, ``axi_fixed_bp`` and
``xlate_device``; ``rand_elem_mix`` fails as expected there too (the LSU reports another errored
beat than the model's first errored element, with another response). The trace tests were not
run (they need ``make traces``).

Not covered at the top level yet
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- Segment accesses (not built): on this tree their instructions are only checked to resolve
  as illegal; the tests of "Segment accesses" above are ready for the RTL.
- Shared cluster: the softfloat corner-vector file (requirements, use case 3) is not used at
  the top level; the FP operands there are drawn special values and random bit patterns. The
  divide bound is checked with the largest digit count of each operation and width, not the
  digits of the operands; the order in which the host merges scalar and vector fflags is the
  host's and is not modelled. The benchmarks are measured at Edge-DSP only.
- Control block: the stall counters, CNT_CTRL, counter wrap, the bus-error log registers
  (BUS_LOG, BUS_ADDR, BUS_PC: the scoreboard compares the LSU's events that feed them, not the
  registers), APB write strobes. The
  read-latency histogram is checked by ``ctrl`` against the bench's own count of AXI
  handshakes, LANE_CG and the gated-cycle counters by ``clkgate`` against the clock probes' count
  of gated cycles, ECC injection under traffic by ``perm_ecc``. The
  bank-conflict counter is checked only by ``bench_bank`` (single streams, against the
  probe's count).
- Bus errors are placed on address ranges chosen at random at the start of a test, not drawn
  per burst, because the model must know them before the instruction executes.
- Interrupts (``o_irq``) other than ECC_CE and ECC_UE.

Planted faults (top level)
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each fault is a deliberate test bug: one line changed in a copy of the design under ``build/``
(never in ``rtl/``), built and run with this bench at Edge-DSP, assertions on.

========================== =============== ===================================================
fault                      tests run       first report
========================== =============== ===================================================
``pip_valu_lane``: vxor    directed,       rand_valu: VRF write of vxor.vi at SEW 32 differs
computes vor at SEW 32     rand_valu,      from the model (20 errors); directed and rand_s1
                           rand_s1         pass
``pip_lsu_ld``: v0 bit of  directed,       rand_mem: VRF write of a masked vle8.v, vma = 1:
byte 3 of each EG taken as rand_mem,       byte 3 holds the loaded byte, the model 0xFF (17
1 at EEW 8 (mask ignored)  rand_s1         errors); rand_s1 the same (18 errors); directed
                                           passes (no masked load)
``pip_wb``: agnostic fill  directed,       directed: VRF write of vlm.v (tail agnostic)
writes 0x00, not 0xFF      rand_valu,      differs from the model (12 errors); rand_valu and
                           rand_mem        rand_mem fail the same way (20 errors each)
``pip_hif``: tval of an    directed,       illegal: resolution of an illegal instruction,
illegal instruction has    illegal,        tval = encoding with bit 0 cleared, model the
bit 0 inverted             rand_s1         encoding (20 errors); rand_s1 the same (10
                                           errors); directed passes (no illegal encoding)
``pip_cluster_sport``: NX  directed_fp,    directed_fp: response to divw (signed overflow)
inverted in the fflags of  rand_sreq       carries NX, the model no flag (4 errors);
divider responses                          rand_sreq: fsqrt.s response without NX (11 errors)
``pip_cluster_sport``: id  directed_fp,    directed_fp: the fmadd.d response carries another
bit 0 inverted on          rand_sreq       request's result (4 errors); rand_sreq: a response
pipelined-unit responses                   with an id that has no request outstanding
``pip_imul``: vsmul never  directed_fp,    rand_mul: VRF write of vsmul.vv at SEW 8 differs
saturates                  rand_mul        from the model (5 errors); directed_fp passed:
                                           its operands had no -2^(SEW-1) pair, which it now
                                           loads (not rerun against this fault)
========================== =============== ===================================================

The three cluster faults were built once in one copy of the design, each enabled by its own
plusarg, under ``/tmp`` rather than ``build/``.

Gated-cycle counters, read-latency histogram and store bus-error address. One copy of the tree
under ``/tmp`` (never committed) held every fault below behind a run-time selector
(``+pip_fault=N``, 0 = the unchanged design); Sensor-Hub ``top_vpu`` was built once from it
(``python3 dv/run_tests.py --build-dir build --config sensor_hub --bench top_vpu`` with the
tests ``ctrl``, ``clkgate``, ``axi_errors`` and ``rand_elem_mix``, which all passed with no
fault selected), and each test was then run by hand with its ``tests.list`` plusargs and
``+pip_fault=N``, judged as the runner judges it:

=============================== =============== ==============================================
fault                           test            result
=============================== =============== ==============================================
CG_LANE_GATED misses the first  clkgate         fails: "after the first program: idle:
cycle of every lane closure                     CG_LANE_GATED rose by 1020 ..., bench's gated
(``pip_ctrl``)                                  cycles 1022" (11 errors)
CG_LANE_GATED misses the cycles clkgate         fails: "after the scalar-only phase: idle:
with a scalar request offered                   CG_LANE_GATED rose by 1546 ..., 1561"
a read-latency bucket bound     ctrl            fails for bound 64 only ("RD_LAT_HIST[2] 14,
one cycle higher (16, 32, 64,                   bench AXI observation 11"); passes for 16, 32,
96, 128, 192 or 256; one run                    96, 128, 192 and 256: no burst had a latency
per bound, ``pip_ctrl_perf``)                   equal to one of those bounds (71 bursts in the
                                                test, the fixed-latency phases in the middle
                                                of each bucket)
a store's bus-error address is  axi_errors,     rand_elem_mix fails ("bus-error event of ...
its burst's AWADDR, not the     rand_elem_mix   address 801003e0 ..., errored burst
first active element of the                     801003e0..801003ff: 801003ec"); axi_errors
burst (``pip_lsu_wr``)                          passes: at Sensor-Hub it makes one bus-error
                                                instruction, not a store
=============================== =============== ==============================================

So the gated-cycle counter check and the store bus-error address check (in ``rand_elem_mix``)
failed on their faults; the histogram check caught a wrong bound only where a burst's latency
happened to equal it, and ``axi_errors`` did not exercise the store bus-error address check at
Sensor-Hub. Not run: Edge-DSP, and the other tests of ``tests.list``.

Histogram bounds and the store bus-error address, again, after ``ctrl`` got its bound phases
and ``axi_errors`` its store corner (this tree). A second scratch copy of the tree under
``/tmp`` (never committed) held 16 faults behind ``+pip_fault=N``: N = 1 .. 7 the bucket bound
16, 32, 64, 96, 128, 192 or 256 one cycle higher, N = 8 .. 14 the same bound one cycle lower
(``pip_ctrl_perf``: both compares of a bound use the changed value, so one bucket still counts
each sample), 15 a store's bus-error address taken as its burst's AWADDR (``pip_lsu_wr``), and
16 the ARSIZE of an element read one above EEW (``pip_lsu_ar``, for the LSU bench below).
Sensor-Hub ``top_vpu`` was built once from it (``python3 dv/run_tests.py --src-root <copy>
--config sensor_hub --bench top_vpu`` with every test of ``tests.list`` that runs at both
configurations and reads no trace, 43 tests: all passed with no fault selected, and each of
their logs equals, line for line but the simulator's time statistics and the corner-case
summary line, the log of the same test in the CI run of the merged tree of "Coverage", except
``ctrl``, whose stimulus changed); each fault then ran by hand with the test's ``tests.list``
plusargs, judged as the runner judges it:

=============================== =============== ==============================================
fault                           test            result
=============================== =============== ==============================================
no fault                        ctrl            passes; the calibration burst at slave latency
                                                48 is measured at 48; each bound phase's burst
                                                at exactly B - 1 and B, in the bench's bucket
bound 16, 32, 64, 96, 128, 192, ctrl            each of the 7 fails, the first report at the
256 one higher (N = 1 .. 7)                     phase at latency B (e.g. "after the bound 16
                                                phase (latency 16): RD_LAT_HIST[0] 7, bench
                                                AXI observation 6"); bound 64 already after
                                                the random program (a burst at 64 there)
the same bounds one lower       ctrl            each of the 7 fails at the phase at latency
(N = 8 .. 14)                                   B - 1 (e.g. "after the bound 256 phase
                                                (latency 255): RD_LAT_HIST[6] 6, bench AXI
                                                observation 7")
no fault                        axi_errors      passes with 16 ranges of 1 to 16 beats: 6
                                                bus-error instructions (6 events equal to the
                                                model), one a store whose event address is
                                                past its errored burst's AWADDR
                                                (``store_buserr 1``)
a store's bus-error address is  axi_errors,     both fail: axi_errors "bus-error event of ...
its burst's AWADDR (N = 15)     rand_elem_mix   address 8000e8c0 ..., errored burst
                                                8000e8c0..8000e8cf: 8000e8ca"; rand_elem_mix
                                                as in the run above
=============================== =============== ==============================================

Before the change ``axi_errors`` (12 ranges of 1 to 4 beats) passed with fault 15: its one
bus-error instruction was a store whose first active element lay at the burst's AWADDR, which
the fault does not change; with 12 ranges of up to 16 beats it passed too. The store corner
(``need``) now makes such a run fail instead of passing without the check having a case.

Edge-DSP, the same copy (``--config edge_dsp``, tests ``axi_errors``, ``ctrl``,
``rand_elem_mix``, ``cover``, ``rand_mem``, ``rand_seg_errors``: all passed with no fault;
``rand_mem``, ``rand_elem_mix``, ``cover`` and ``rand_seg_errors`` also have logs equal to the
CI run's, as at Sensor-Hub): ``ctrl`` fails on each of the 14 planted bounds, at the same
phases as at Sensor-Hub (bound 64 one lower already after the random program);
``axi_errors`` has 21 bus-error instructions, 21 events equal to the model, 10 of them stores
with their address past the burst's AWADDR, and fails on fault 15 ("address 800094a0 ...,
errored burst 800094a0..8000953f: 800094b0"). The first Edge-DSP run of the new
``axi_errors`` failed on the scoreboard, not the RTL: the event of a ``vl2re8.v`` came after the
load's completion, when the scoreboard had released the model's result, and was compared with
zeros; the scoreboard now keeps the expected fields from the commit ("Scoreboard").


Chaining per segment field group (``seg_chain``). Two faults, each in its own copy of the tree
under ``build/`` (``python3 dv/run_tests.py --build-dir <dir> --src-root <copy> --config
sensor_hub --bench top_vpu --test '*/top_vpu/seg_chain'``), Sensor-Hub; the unchanged tree
passes (10 of 10 early starts, dependent start 2 cycles):

=============================== ==================================================================
fault                           result
=============================== ==================================================================
order keys not rotated          fails: with assertions on, ``pip_sched_sb`` ``a_wprog_in_ra``;
(``pip_sched_issue``: every     with ``+verilator+noassert`` the scoreboard's VRF write checks
entry's key shift 0)            (``vadd.vx`` of field 0 reads its EG 1 before the load wrote it: 6
                                errors), the counter passes (10 of 10 early, 2 cycles): the fault
                                lets consumers start too early, not late
RAW hit on a segment            fails: with assertions on, ``pip_sched_hz`` ``a_ahead``; with
producer's whole write range    ``+verilator+noassert`` the test's own checks: "4 of 10 consumers
while it is live                started before their segment load's last write", dependent start
(``pip_sched_hz``, entries with 9 cycles against 3 (NF 4 / EMUL 2 and NF 2 / EMUL 4; at
a key shift above 0)            Sensor-Hub NF 8 / EMUL 1 has key shift 0 and is unaffected)
=============================== ==================================================================

MBIST port (``mbist``). One copy of ``rtl/`` under ``/tmp`` (never committed) held the faults
below behind a run-time selector (``+pip_mutant=M<N>``); Sensor-Hub ``top_vpu`` was built once
from it (``python3 dv/run_tests.py --src-root <copy> --build-dir build/mut --config sensor_hub
--bench top_vpu``: ``mbist`` passed with no fault selected) and ``mbist`` was run by hand with
its ``tests.list`` plusargs and each selector. Every fault fails the test (select numbers at
Sensor-Hub: VRF 0..7, read data buffer 8, result queues 9..13):

=============================================== ===============================================
fault                                           result
=============================================== ===============================================
PERM's result queue MBIST enable never set      select 12: 147 wrong reads (read data zero)
(``pip_top``)
ARITH2's body MBIST enable never set            select 11: 157 wrong reads
(``pip_wb``)
read data buffer selected at RAM select         select 8: 142 wrong reads
NLANES * 4 + 1 (off by one, ``pip_top``)
VRF read data always from lane 0                selects 4..7: 64 to 73 wrong reads each
(``pip_vrf_ctrl``)
slice index one address bit low                 selects 9..13: 34 to 72 wrong reads each
(``pip_ram_1r1w``)
MBIST write data not repeated over the word     selects 9..13: 33 to 73 wrong reads each
(``pip_ram_1r1w``)
``i_mbist_en`` does not open the lane clock     stopped by ``pip_lane``'s assertion
gates (``pip_ctrl_cg``; own copy and build)     ``a_gated_no_vrf_access``; with
                                                ``+verilator+noassert``: selects 0..7 wrong
=============================================== ===============================================

The ``mbist`` test holds scan enable low, so it does not see the scan-enable faults of the RAM
wrapper (see "RAM wrappers" below). ``scan`` does: with scan enable not blocking the accesses of
``pip_ram_1r1w`` (``if (i_scan_en)`` planted as ``if (1'b0)``, own copy and build, Sensor-Hub,
on RTL whose assertions are off during scan shift as the integration guide, "DFT", requires) it
fails with 8 errors: the four MBIST writes of the shift are read back from their RAMs (selects
0, 7, 8 and 11). No other fault was planted for it.

Netlist smoke test
~~~~~~~~~~~~~~~~~~

The release gate of the requirements ("Verification and sign-off": ``make pnr`` takes
Sensor-Hub to a routed layout, "a smoke test then passes on the netlist"). A netlist has none of
the units the probes bind into, so the smoke test needs only pip_top's ports.

- Port-only mode (``+ports_only=1``, ``env_cfg``): the environment reads no probe and binds no
  probe monitor. The scoreboard checks, against the reference model as in the other tests,
  every resolution (kind, cause, tval, element), every completion in order (tag, partial,
  fflags, vxsat, scalar result), dispatch tags, resolution order, the ordering handshake,
  quiesce, memory idle, and at the end the whole memory image. It leaves out what only the
  probes show: the VRF writes and the final VRF, issue order, completion after the
  instruction's writes, the unissued-instruction term of the memory-idle check, and bus-error
  events (an instruction that the model reports with a bus error fails the test, since its
  event cannot be checked). A result therefore counts only where it reaches memory, a
  completion or a trap.
- ``tb_top_smoke`` (``dv/tests/top_vpu``): the harness's clock, bench interfaces and port
  connections, without any bind (no probe, no boundary checker) and without a reference into
  the design; the host monitor's quiesce request is the pin. It refuses to run without
  ``+ports_only=1``. ``make smoke`` builds it from the top_vpu file list with the probe,
  checker and harness files left out, and fails if a bench file it lists contains a bind.
- Tests (``tests.list``): ``smoke_directed`` (``+test=directed``: every sum stored, also
  checked against an independent sum of the input bytes) and ``smoke_fir`` (``+test=trace``
  on the fir Spike trace: 544 vector instructions at Sensor-Hub, 136 at Edge-DSP; every
  output is stored by ``vse16.v``, ``vnclip.wi`` reports vxsat in its completion, and the final
  memory is also compared with Spike's). They run in the regular ``top_vpu`` build too, where
  the probes are bound but not read (``python3 dv/run_tests.py --build-dir build --config
  sensor_hub --bench top_vpu --test '*/top_vpu/smoke_*' -j 2``: 2 passed at Sensor-Hub, and 2
  passed with ``--config edge_dsp``).
- ``make smoke [CONFIG=<config>] [NETLIST=<file>]``: default Sensor-Hub; with ``NETLIST`` the
  netlist's modules take the place of the RTL modules of the same names (pip_top for a chip
  netlist, one unit for a block's netlist in the RTL of the rest), with the kit's
  combinational cell models from ``$FLOW_HOME/platforms/asap7/verilog/stdcell`` (read where
  they lie; Verilator 5.052 runs their primitives, and ignores their specify blocks), the
  project's models of the kit's sequential cells (``dv/cells/asap7_seq.sv``: each flop an
  ``always_ff`` on its clock edge, each latch and clock gate as in the kit's function, under the
  cells' names, in place of the kit's flops built from user-defined primitives, which in
  Sensor-Hub pip_top do not sample as the RTL's flops on the same lane clock do; see the
  ``pip_vrf_slice`` runs below) and the project's models of the RAM
  macros under the macros' names (``dv/macros/macros.f``: fakeregfile_32x46, fakeregfile_64x64,
  fakeregfile_128x64, each an instance of ``pip_fakeregfile_model`` with the macro's size; the
  common-cells specification, "Flop or macro"), so a netlist that holds macros elaborates and
  its RAMs behave as in the RTL; the RTL build does not read them. The netlist's datapath
  flops have no reset; they start from the bench's random initial state (``--x-initial
  unique``, ``+verilator+rand+reset+2``), as on the RTL. The summary
  (``build/smoke/<config>/<rtl|netlist>/summary``) gives the wall time and peak memory of
  the Verilator run, the C++ compile and each test. ``make pnr`` runs it on the routed
  netlist it has just made (the smoke step, not in CI).

Runs (7 shared cores, ``taskset -c 0-4,6``, ``-j2``):

=========================== ================== ================== ===========================
``make smoke``              Verilator          C++ compile        tests
=========================== ================== ================== ===========================
``CONFIG=sensor_hub`` (RTL) 42 s, 432 MB       741 s, 723 MB      both pass: smoke_directed
                                                                  0.8 s, smoke_fir 2.5 s
                                                                  (5,340 cycles to the last
                                                                  vector completion)
``CONFIG=edge_dsp`` (RTL)   363 s, 715 MB      1,146 s, 799 MB    both pass: smoke_directed
                                                                  1.4 s, smoke_fir 1.7 s
                                                                  (1,200 cycles)
``NETLIST=<pip_top>``       stopped unfinished --                 not run
                            after 1 h 42 min
                            (59 min CPU),
                            7.7 GB
=========================== ================== ================== ===========================

The netlist is the hierarchical Sensor-Hub pip_top of the ``make synth
CONFIG=sensor_hub`` run (778,409 cells, 83,789 flops; doc/units/syn.rst, "What was run and
what was not"). On the loaded machine (load 12 to 24 on the shared cores) its Verilator run had not
finished when it was stopped at the deadline; the C++ compile and the two tests were not
reached, so their time and memory on a netlist are not known.

Runs with the macro models (8 shared cores at a load of 16 to 23, ``make -j2 smoke``, the
``pip_dec`` run ``-j1``, except the rows marked ``make -j3``; the time of the whole target from
``/usr/bin/time``; the kit's sequential cell models except where a row says otherwise). The
netlists are ``build/syn/sensor_hub/results/asap7/<unit>/base/1_2_yosys.v`` of ``make synth
CONFIG=sensor_hub SYN_TOP=<unit>`` (the flow writes no ``1_synth.v``), each in place of its RTL
module in Sensor-Hub pip_top:

=================================== ================== ================ ============================
``make smoke CONFIG=sensor_hub``    Verilator          C++ compile      tests
=================================== ================== ================ ============================
RTL                                 317 s, 481 MB      902 s, 737 MB    both pass (0.5 s, 1.3 s);
                                                                        target 1,222 s
``NETLIST=`` ``pip_dec``            159 s, 525 MB      1,113 s, 802 MB  both pass (0.3 s, 0.8 s);
(2,174 cells, no macro)                                                 target 1,275 s
``NETLIST=`` ``pip_vrf_slice``      68 s, 720 MB       799 s, 998 MB    both fail (see below);
(9,863 cells, 8                                                         target 871 s, 998 MB peak
fakeregfile_32x46)
the same netlist, without the       6 s: stops at      --               not run
macro models                        elaboration,
                                    8 x MODMISSING
                                    fakeregfile_32x46
the same netlist, with the          74 s, 697 MB       135 s, 976 MB    both pass (0.4 s, 1.1 s);
project's sequential cell models                                        target 211 s
(``make -j3``, load 3 to 12)
``NETLIST=`` ``pip_dec``, with the  58 s, 519 MB       155 s, 737 MB    both pass (0.5 s, 1.1 s);
project's sequential cell models                                        target 215 s
(``make -j3``, load 3 to 12)
``NETLIST=`` ``pip_wb`` (holds      12 s: stops at     --               not run; target 12 s,
fakeregfile_32x46; ``make -j3``,    elaboration, 4                      525 MB peak
load 3 to 12)                       port connections
=================================== ================== ================ ============================

The ``pip_wb`` netlist stops at elaboration before any macro is reached: pip_top connects
unpacked arrays to ``pip_wb``'s ports ``i_res``, ``o_res_credit``, ``o_vrf_wr`` and ``o_wprog``
(each ``[NRES]`` or ``[NWCH]``), and in the netlist each of these ports is one flat vector
(``input [1849:0] i_res``, ``output [4:0] o_res_credit``, ``output [607:0] o_vrf_wr``,
``output [43:0] o_wprog``), which Verilator refuses ("Illegal input port connection ...
mismatch between port which is not an array, and expression which is an array"). A unit
netlist takes the place of its RTL module only where every port of the module is a packed type;
a netlist of pip_top, whose ports are all packed, is not affected.

With the kit's sequential cell models, on the ``pip_vrf_slice`` netlist both tests run to their
end and fail on data: ``smoke_directed`` with 5 errors (the final memory image differs in 4 words
and one stored sum), ``smoke_fir`` with 18 (the first, the completion of tag 0, ``vnclip.wi``,
reports vxsat 1 where the model has 0). The failure is the same with ``+verilator+rand+reset``
0, 1 and 2 (seeds 1, 2, 3), so it does not come from the random initial state. The netlist
itself is right: beside the RTL slice in a bench of its own (both on one clock behind
``pip_icg`` whose enable is random, SECDED-coded random writes, random reads and requester bank
selects, 20,000 cycles, three seeds), its read data, wherever a read is consumed, and its ECC
outputs equal the RTL slice's; it also passes the VRF unit bench. In Sensor-Hub pip_top, where
the lane's RTL flops and the netlist's flops share the lane clock, the same netlist passes both
smoke tests when only the flop cell (``DFFHQx4_ASAP7_75t_R``, its only sequential cell) is
modelled as an ``always_ff``, the macro and combinational models unchanged (a build by hand in
``/tmp``); so the kit's primitive-based flop model does not sample as an RTL flop does there in
Verilator, although a small bench of one such flop beside RTL flops on a gated clock samples
right (the exact scheduling was not isolated). ``make smoke`` therefore reads the project's
sequential cell models, and with them ``make -j3 smoke`` passes both tests on the
``pip_vrf_slice`` netlist: a netlist that holds macros passes the smoke tests.

Planted faults. One copy of the tree under ``/tmp`` (never committed) held two faults behind
plusargs (fault 1: bit 8 of every W beat inverted in ``pip_lsu_wr``; fault 2: vxsat of every
completion cleared in ``pip_top``), built with ``make smoke CONFIG=sensor_hub`` there (both
tests pass without a fault); each test was run by hand with its ``tests.list`` plusargs and
``+pip_fault=<n>``, and judged as the runner judges it:

======= ================ ====================================================================
fault   test             result
======= ================ ====================================================================
1       smoke_directed   fails: "final memory at 0000000080001000: cc965caea7918be8, model
                         cc965caea7918ae8" (5 errors)
1       smoke_fir        fails: "final memory at 0000000080001300: fbbcf30bed11d554, model
                         fbbcf30bed11d454" (5 errors, the Spike image differs too)
2       smoke_directed   passes: none of its instructions saturates
2       smoke_fir        fails: "completion of tag 4 insn be87b657 (vnclip.wi) ... vxsat 0,
                         model ... 1" (3 errors)
======= ================ ====================================================================

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL and the cover points of the
test plan from the test run of ``make test``, at both configurations.

How it is measured
~~~~~~~~~~~~~~~~~~

- Instrumentation. The test runner builds every bench with Verilator's ``--coverage-line``
  and the settings of ``dv/coverage/coverage.vlt``: only ``rtl/`` is instrumented (not the
  testbench), and that file is also the one list of exclusions, each with its reason. Every
  test writes its own data file ``build/<config>/<bench>/<test>.cov.dat``; the top-level bench
  adds its covergroups (``--coverage-user``). No bench is built a second time for coverage.
- Merge. ``make coverage`` (``dv/coverage/coverage.mk``, ``dv/coverage/cov_report.py``) takes
  the data file of every test of every bench of a configuration, merges them with
  ``verilator_coverage --write`` into ``build/coverage/<config>.dat`` and counts from it. A test
  whose data file is missing, or older than its bench's last build, is run first (the runner,
  for those tests only); a test that then still has none fails the target unless it is a
  listed failing test. In one make with ``test`` (as in CI) the target waits for the test run.
- Lines and branches. A branch is one arm of an ``if``, ``else if``, ``case`` item or
  conditional operator: every point of ``--coverage-line`` other than a plain block. A line is
  a source line that a block or an arm spans. Both are counted per source location: a line or
  branch is covered when any instance of its module in any test of that configuration reached
  it. Figures are per unit (the folder ``rtl/<unit>``) and in total, per configuration.
  Per-file counts and every line and branch not reached are written to
  ``build/coverage/<config>/files.txt`` and ``missed.txt``.
- Bars. Each figure must reach 90 % of lines and 90 % of branches. The check of unit ``u`` at
  configuration ``c`` has the id ``c/coverage/u`` (``c/coverage/total`` for the total); a
  figure below its bar fails the target unless that id is listed under "Failing tests" in
  :doc:`known-issues`, in which case it is reported as an expected failure (the test runner's
  parser reads the list).
- Cover points. The bins of the covergroups (``coverage`` and ``host_sreq_monitor`` of the
  top-level environment) are read from the merged data, because ``get_coverage()`` returns 0
  in Verilator. The check ``c/coverage/cover_points`` fails when a bin is neither hit nor listed
  in "Cover-point bins not hit" below (item ``<config|*>/<covergroup>.<coverpoint>.<bin>``,
  where ``*`` in the bin matches any text and ``{a..b}`` any number from a to b, and a reason);
  a listed pattern that matches no missed bin is reported so that it can be removed.
- Exclusions (``dv/coverage/coverage.vlt``): the generated register block and its package
  (PeakRDL); the technology models ``pip_fakeram_model`` and ``pip_fakeregfile_model`` and the
  macro mappings ``pip_ram_macro_1r1w`` and ``pip_ram_macro_1rw`` (their only points are in the
  macro-selection function, which only elaboration evaluates; the ASAP7 macro branches are not
  compiled in simulation); assertion-only code: the boundary checker and every
  ```ifndef SYNTHESIS`` region (each module's assertions and the functions only they call);
  and three files that cannot be instrumented: ``pip_lzc``, ``pip_popcount`` and
  ``pip_fma_csa``. Once the conditional operators of these counting trees are instrumented, the
  simulator no longer breaks the bit-level combinational cycles of their vectors, and values
  downstream are sampled before they settle (the FMA bench's normalization assertion failed);
  the ``common_count`` and ``fma`` benches check their function. Where the same effect appears
  without changing results (the VRF arbiter's priority matrix), the warning (UNOPTFLAT) is
  waived in coverage builds and the file stays measured.
- Return arms (the ``report-arm: return`` line of ``dv/coverage/coverage.vlt``, applied to the
  data by the report): an ``if``, ``else`` or ``case`` arm whose statement is a ``return``, a
  function's early exit, is left out of the figures, because Verilator never counts it. Its
  ``--coverage-line`` counter stands after the arm's statements, so the ``return`` leaves the
  function first: a two-function example (``if (!a) return ...; else if (b) return ...; else
  return ...;`` against the same function assigning a result that it returns once; Verilator
  5.052, 11 calls) reads 0 on every arm of the first and the true counts on the second, and in
  the merged data of the CI run of "Figures", at both configurations, every one of the 75
  return-arm points of ``rtl/`` outside the assertion regions (34 arms in
  ``pip_cluster_sport``, ``pip_fma_round``, ``pip_imul``, ``pip_lsu_fe``, ``pip_perm_red``,
  ``pip_lsu_pkg`` and ``pip_sched_range``; one of them in the segment tables since moved out)
  reads 0, nf_div's shift cases too although every span access runs them. The report lists
  them in ``build/coverage/<config>/return_arms.txt`` and fails when one has a count (the
  reason would no longer hold). What they compute is checked
  functionally: ``axcache`` by the AXI monitor on every burst (AxCACHE against the page
  attributes; the ``device`` tests have device and non-cacheable pages), nf_div by the
  page-boundary element of every two-page span access and of the segment tests at NF 2, 4 and
  8 (``segilv``, ``segtrap``: traps at segment k), the other arms by their units' tests. Where
  such a function is rewritten to assign its result and return once, its arms are counted
  again and drop out of the list.

Figures
~~~~~~~

``make coverage`` in the ``.ci/run`` of the merged tree ("CI run time"), every test of both
configurations (E: Edge-DSP, S: Sensor-Hub); ``rtl/pkg`` was below its bar and listed in
:doc:`known-issues` (its segment block layout tables are constant functions that only
elaboration evaluates); its figure since then follows the table.

========== ============ ============ ============ ============ ================
unit       lines E      branches E   lines S      branches S   check
========== ============ ============ ============ ============ ================
cluster    97.7 %       97.0 %       97.7 %       97.1 %       pass
common     100.0 %      100.0 %      100.0 %      100.0 %      pass
ctrl       96.5 %       93.5 %       96.5 %       93.5 %       pass
dec        100.0 %      100.0 %      100.0 %      100.0 %      pass
hif        100.0 %      100.0 %      100.0 %      100.0 %      pass
lsu        99.8 %       98.9 %       99.8 %       98.7 %       pass
perm       99.7 %       99.1 %       99.4 %       98.8 %       pass
pkg        54.1 %       68.6 %       54.1 %       68.6 %       listed (below 90)
sched      99.2 %       98.5 %       99.2 %       98.5 %       pass
seq        100.0 %      100.0 %      100.0 %      100.0 %      pass
top        97.5 %       94.7 %       97.5 %       94.7 %       pass
valu       100.0 %      100.0 %      100.0 %      100.0 %      pass
vrf        100.0 %      100.0 %      100.0 %      100.0 %      pass
wb         100.0 %      100.0 %      100.0 %      100.0 %      pass
total      98.5 %       98.3 %       98.4 %       98.3 %       pass
========== ============ ============ ============ ============ ================

``rtl/pkg`` since that run: the segment block layout's table functions moved to
``pip_lsu_seg_pkg`` (excluded, elaboration only) and the return arms left out (above). Measured
with ``python3 dv/coverage/cov_report.py --build-dir build --config <c> --no-run`` on the data
of the 60 LSU bench tests at each configuration (``python3 dv/run_tests.py --bench lsu``; 57
data files, the three listed failing tests among them; no other bench's data was there, so
that report's other figures are partial and its other checks fail for missing data):
``pkg`` 100.0 % of lines (66 of 66) and 100.0 % of branches (24 of 24) at Edge-DSP and at
Sensor-Hub, against 90.4 % (66 of 73) and 77.4 % (24 of 31) with the ten return-arm points of
``nf_div`` and ``axcache`` counted. In the merged data of the CI run above only
``pip_lsu_pkg`` has points in ``rtl/pkg``, and only ``rtl/lsu`` imports it, so the data of the
other benches (the top level's included) adds no point there that the LSU bench could miss.

Cover points in that run: 2,969 of 3,577 bins hit at Edge-DSP and 2,968 at Sensor-Hub, every
other bin listed below (0 neither hit nor listed). An earlier, partial report follows.

Cover points at Sensor-Hub (``python3 dv/coverage/cov_report.py --config sensor_hub --no-run``
on the data of the 50 top-level tests of ``tests.list`` at Sensor-Hub, the trace tests included
after ``make traces``, all passing; the data of the unit benches was not there, so the line and
branch figures of that report, 98.5 % of lines and 97.6 % of branches in total, come from the
top level alone): 2,855 of 3,265 bins hit
(87.4 %); the 410 others are listed below, each a combination that cannot happen (0 neither hit
nor listed). The bins that only chance reached before (legal combinations of ARITH1 and
ARITH2 operations with LMUL, masking and vstart, of scalar-port operations with format and
rounding mode, indexed accesses with LMUL and vstart) are reached by ``cover`` and
``rand_index_lmul`` by construction or by their knobs. Every bin of every single coverpoint is
hit; the misses are cross bins. ``rtl/pkg`` has no point that simulation reaches (its functions
compute elaboration constants). In that run ``cover`` walked its tables at VLMAX (4,856
instructions); its vl is now 2 to 16 elements, which the crosses do not count. At Edge-DSP the
same report on the data of the 62 top-level tests there (62 data files merged; the present
``cover`` among them, the unit benches not run): 2,855 of 3,265 bins hit (87.4 %), the 410
others listed (0 neither hit nor listed); 98.7 % of lines and 97.9 % of branches in total. The Edge-DSP benchmarks listed as failing in :doc:`known-issues` failed as
listed there; every other test passed.

What the figures count: Verilator's line coverage instruments procedural blocks and the arms
of conditional operators; a continuous assignment without a conditional operator has no point
and is not counted, so much of the datapath (assignments, instance connections) is outside
these figures. Toggle coverage is not measured.

Cost. The instrumentation is in every test build, so ``make test`` pays for it once and
``make coverage`` after it only merges and counts: 10 s for the Sensor-Hub data (118 data
files, 9 s of it in ``verilator_coverage``); alone, with no data, it runs the test suite
first (the tests without data), so it then takes as long as ``make test``. Slow-down of
instrumented builds against the same runner without ``--coverage-line`` (Sensor-Hub, same
options otherwise, on the shared machine, so wall times vary with its load):

- ``lsu`` bench: Verilator run 11.3 s CPU against 10.3 s; C++ compile 454 s CPU against
  280 s (1.6 x); its 49 tests that ran undisturbed in both take 137 s against 100 s in sum
  (1.37 x; 1.1 x to 2.1 x per test).
- ``top_vpu`` bench: the tests ``directed``, ``rand_mem`` and ``trace_matrix`` take 1.2 s,
  2.7 s and 8.4 s instrumented against 0.6 s, 1.2 s and 3.8 s (2.0 x to 2.25 x). The
  uninstrumented build took 70 s CPU in Verilator and 924 s CPU to compile; the instrumented
  one is not compared, because its compile was finished by hand (next item).
- Compile of the construction code: with coverage, Verilator puts the registration of every
  coverage point into one function of the construction (``__Slow``) code, 18,256 calls for the
  Sensor-Hub ``top_vpu`` build. The bench's ``-CFLAGS -O2`` compiled that code at ``-O2``, where
  this one file did not finish in 60 minutes; at ``-O0`` it took 35 s. The bench's ``tb.f``
  therefore no longer passes ``-O2`` (evaluation code and the reference model keep ``-O2``
  from the runner's ``OPT_FAST``); that build has not been timed again. The other benches with
  ``-CFLAGS -O2`` have far fewer points (``lsu`` compiled in 454 s CPU in all).

Cover-point bin names
~~~~~~~~~~~~~~~~~~~~~

Bin names are Verilator's: the bins of an array bin are numbered from 0 in value order. For
``cp_op``: VALU ``valu[k]`` with k the ``pip_valu_op_e`` value, memory kinds ``mem[0..12]`` (unit
load, unit store, mask load, mask store, whole-register load, whole-register store, strided
load, strided store, indexed-unordered load and store, indexed-ordered load and store,
fault-only-first load), ARITH1 ``a1[pip_mul_op_e]``, ARITH2 ``a2[pip_fp_op_e]``, PERM
``perm[pip_perm_op_e]``; SEW ``s[0..3]`` (8 to 64); LMUL ``l[0..6]`` (1, 2, 4, 8, 1/8, 1/4,
1/2); hazard distance ``none`` and ``d[0..7]`` (1 to 8) and kind ``k[0..3]`` (none, RAW, WAW,
WAR); scalar requests ``op[pip_sop_e]`` and rounding mode ``rm[0..4]``; a one-bit coverpoint
(masked, vstart != 0, FP64) ``auto_0`` / ``auto_1``. A cross bin joins its bins with ``_x_``.
Most bins below are combinations that the vector specification makes illegal (the decoder
resolves them as illegal-instruction traps, so they never commit); the others are named with
the reason they are not reached.

Cover-point bins not hit
~~~~~~~~~~~~~~~~~~~~~~~~

- ``*/cg_seg.cp_emul.m[6]`` -- EMUL 8 with NF >= 2 needs more than 8 registers: illegal.
- ``*/cg_seg.x_nf_emul.n[{3..6}]_x_m[4]`` -- NF 5 .. 8 at EMUL 2: illegal (NF x EMUL > 8).
- ``*/cg_seg.x_nf_emul.n[{1..6}]_x_m[5]`` -- NF 3 .. 8 at EMUL 4: illegal.
- ``*/cg_seg.x_nf_emul.n[*]_x_m[6]`` -- EMUL 8: illegal.
- ``*/cg_insn.x_hz.d[*]_x_k[0]`` -- a dependency at some distance always has a kind.
- ``*/cg_insn.x_hz.none_x_k[{1..3}]`` -- no dependency within 8 instructions has no kind.
- ``*/cg_insn.x_sew_lmul.s[{1..3}]_x_l[4]`` -- SEW above LMUL x ELEN (LMUL 1/8) is a reserved
  vtype (vill): such instructions trap.
- ``*/cg_insn.x_sew_lmul.s[{2..3}]_x_l[5]`` -- as above (LMUL 1/4).
- ``*/cg_insn.x_sew_lmul.s[3]_x_l[6]`` -- as above (LMUL 1/2).
- ``*/cg_insn.x_op_sew.valu[{26..29}]_x_s[3]`` -- widening add/subtract at SEW 64: illegal
  (2 x SEW above ELEN).
- ``*/cg_insn.x_op_sew.valu[{32..33}]_x_s[3]`` -- narrowing shifts at SEW 64: illegal.
- ``*/cg_insn.x_op_sew.valu[{44..45}]_x_s[3]`` -- narrowing clips at SEW 64: illegal.
- ``*/cg_insn.x_op_sew.valu[{30..31}]_x_s[0]`` -- vzext/vsext at SEW 8: illegal (no source
  EEW below 8).
- ``*/cg_insn.x_op_sew.a1[{4..6}]_x_s[3]`` -- widening multiplies at SEW 64: illegal.
- ``*/cg_insn.x_op_sew.a1[{11..14}]_x_s[3]`` -- widening multiply-adds at SEW 64: illegal.
- ``*/cg_insn.x_op_sew.a1[{20..22}]_x_s[{0..1}]`` -- FP divide and square root at SEW 8 and
  16: illegal (no FP16 in this release).
- ``*/cg_insn.x_op_sew.a2[*]_x_s[0]`` -- FP at SEW 8: illegal.
- ``*/cg_insn.x_op_sew.a2[{0..44}]_x_s[1]`` -- FP at SEW 16 other than the int16-to-FP32
  widening and FP32-to-int16 narrowing conversions: illegal (no FP16).
- ``*/cg_insn.x_op_sew.a2[47]_x_s[1]`` -- vfwcvt.f.f at SEW 16 (from FP16): illegal.
- ``*/cg_insn.x_op_sew.a2[{52..55}]_x_s[1]`` -- narrowing conversions to FP16: illegal.
- ``*/cg_insn.x_op_sew.a2[{12..18}]_x_s[3]`` -- widening FP arithmetic at SEW 64: illegal.
- ``*/cg_insn.x_op_sew.a2[{41..55}]_x_s[3]`` -- widening and narrowing conversions at SEW 64:
  illegal.
- ``*/cg_insn.x_op_sew.perm[{4..5}]_x_s[{0..1}]`` -- vfslide1up/down at SEW 8 and 16: illegal.
- ``*/cg_insn.x_op_sew.perm[{19..24}]_x_s[{0..1}]`` -- FP reductions at SEW 8 and 16: illegal.
- ``*/cg_insn.x_op_sew.perm[32]_x_s[{0..1}]`` -- vfmv.f.s at SEW 8 and 16: illegal.
- ``*/cg_insn.x_op_sew.perm[{17..18}]_x_s[3]`` -- widening integer reductions at SEW 64:
  illegal.
- ``*/cg_insn.x_op_sew.perm[{23..24}]_x_s[3]`` -- widening FP reductions at SEW 64: illegal.
- ``*/cg_insn.x_op_lmul.valu[{26..29}]_x_l[3]`` -- widening at LMUL 8: illegal (EMUL 16).
- ``*/cg_insn.x_op_lmul.valu[{32..33}]_x_l[3]`` -- narrowing at LMUL 8: illegal.
- ``*/cg_insn.x_op_lmul.valu[{44..45}]_x_l[3]`` -- narrowing clips at LMUL 8: illegal.
- ``*/cg_insn.x_op_lmul.valu[{30..31}]_x_l[4]`` -- vzext/vsext at LMUL 1/8: illegal (source
  EMUL below 1/8).
- ``*/cg_insn.x_op_lmul.a1[{4..6}]_x_l[3]`` -- widening multiplies at LMUL 8: illegal.
- ``*/cg_insn.x_op_lmul.a1[{11..14}]_x_l[3]`` -- widening multiply-adds at LMUL 8: illegal.
- ``*/cg_insn.x_op_lmul.a1[{20..22}]_x_l[{4..5}]`` -- FP divide and square root at LMUL 1/8
  and 1/4: illegal (SEW 32 or 64 needs LMUL 1/2 or more).
- ``*/cg_insn.x_op_lmul.a2[*]_x_l[4]`` -- FP at LMUL 1/8: illegal.
- ``*/cg_insn.x_op_lmul.a2[{0..44}]_x_l[5]`` -- FP at LMUL 1/4 other than the SEW 16
  conversions: illegal.
- ``*/cg_insn.x_op_lmul.a2[47]_x_l[5]`` -- vfwcvt.f.f at LMUL 1/4 (SEW 16): illegal.
- ``*/cg_insn.x_op_lmul.a2[{52..55}]_x_l[5]`` -- narrowing conversions to FP16: illegal.
- ``*/cg_insn.x_op_lmul.a2[{12..18}]_x_l[3]`` -- widening FP arithmetic at LMUL 8: illegal.
- ``*/cg_insn.x_op_lmul.a2[{41..55}]_x_l[3]`` -- widening and narrowing conversions at LMUL 8:
  illegal.
- ``*/cg_insn.x_op_lmul.perm[{4..5}]_x_l[{4..5}]`` -- vfslide1up/down at LMUL 1/8 and 1/4:
  illegal.
- ``*/cg_insn.x_op_lmul.perm[{19..24}]_x_l[{4..5}]`` -- FP reductions at LMUL 1/8 and 1/4:
  illegal.
- ``*/cg_insn.x_op_lmul.perm[32]_x_l[{4..5}]`` -- vfmv.f.s at LMUL 1/8 and 1/4: illegal.
- ``*/cg_insn.x_op_masked.valu[{3..4}]_x_auto_0`` -- vadc/vsbc have only the form that reads
  v0.
- ``*/cg_insn.x_op_masked.valu[{46..53}]_x_auto_1`` -- mask-register logical operations have
  no masked form.
- ``*/cg_insn.x_op_masked.valu[{55..56}]_x_auto_1`` -- vmv.s.x and vmv<nr>r.v have no masked
  form.
- ``*/cg_insn.x_op_masked.mem[{2..5}]_x_auto_1`` -- mask and whole-register loads and stores
  have no masked form.
- ``*/cg_insn.x_op_masked.a2[32]_x_auto_1`` -- vfmv.s.f has no masked form.
- ``*/cg_insn.x_op_masked.perm[8]_x_auto_1`` -- vcompress has no masked form.
- ``*/cg_insn.x_op_masked.perm[{31..32}]_x_auto_1`` -- vmv.x.s and vfmv.f.s have no masked
  form.
- ``*/cg_insn.x_op_vstart.perm[{8..30}]_x_auto_1`` -- vcompress, reductions, vcpop, vfirst,
  vmsbf/vmsif/vmsof and viota with vstart != 0: illegal.
- ``*/cg_sreq.x_op_fmt.op[{21..28}]_x_auto_1`` -- M operations have no FP format (the host
  sends 0).

Boundary assertions
-------------------

``pip_top_checker`` (``rtl/top/pip_top_checker.sv``, own file list
``rtl/top/pip_top_checker.f``, in no synthesis file list) holds the concurrent assertions of
the ``pip_top`` boundary; :doc:`integration`, "Boundary checker", tells integrators how to bind
it. ``tb_harness`` binds it to ``pip_top``, so every top-level test runs it with assertions on;
a violation is an ``$error`` that fails the test. Each rule is written as a clocked
``assert property`` of one implication or expression over sampled values, ``$past`` and
``$stable`` and the checker's own counters (no ``or``, ``within`` or ``[->N]``, which
Verilator does not check). The checker keeps, reset with ``i_rst_n``: the dispatch, resolution,
commit and completion tag pointers with the illegal-instruction resolutions per tag, and the
count of committed instructions not completed (with the IB and the scoreboard full every tag
can be in that state, so pointers alone cannot tell full from empty); one read
burst per ARID with its length and beat count; the queue of accepted AWs whose W beats are not
all accepted, with the B responses due per AWID; the outstanding scalar ids and translation
requests.

=================== ==== =====================================================================
rule                side what it checks
=================== ==== =====================================================================
``R_AR_HOLD``       VPU  ARVALID held until ARREADY, AR payload stable
``R_AW_HOLD``       VPU  AWVALID held until AWREADY, AW payload stable
``R_W_HOLD``        VPU  WVALID held until WREADY, WDATA, WSTRB, WLAST stable
``R_AR_BURST``      VPU  INCR, AxSIZE at most the bus width, at most 16 beats, within a 4 KiB page
``R_AW_BURST``      VPU  as ``R_AR_BURST`` for writes
``R_AR_ID``         VPU  no AR for an ARID with a burst outstanding
``R_W_ORDER``       VPU  a W beat only for an AW already accepted
``R_WLAST``         VPU  WLAST on the burst's last beat and on no other (beat count)
``R_WR_LIMIT``      VPU  at most 8 write bursts outstanding
``R_RB_READY``      VPU  RREADY and BREADY high
``R_R_ID``          mem  an R beat only for an ARID with a burst outstanding
``R_RLAST``         mem  RLAST on the burst's last beat and on no other (beat count)
``R_B_ID``          mem  B only for a burst of that AWID whose last W beat was accepted
``R_AXI_X``         both no X on the AXI valids and readies after reset
``R_DISP_TAG``      VPU  ``o_disp_tag``: 0 after reset, +1 per handshake, the flushed tag after a
                         flush
``R_QUIESCE``       VPU  no ``o_disp_ready`` after a cycle with ``i_quiesce_req``; never with
                         ``o_quiesce_ack``
``R_RESOL_ORDER``   VPU  one resolution per dispatched instruction, in tag order
``R_RESOL_FIELDS``  VPU  kind 0..2; OK with cause, tval and elem 0; TRIM with elem > 0
``R_COMMIT``        host commit of a resolved, uncommitted instruction that is not an
                         illegal-instruction trap
``R_FLUSH``         host flush of an uncommitted tag or ``o_disp_tag``, not of the one committed
                         in the same cycle
``R_CPL_ORDER``     VPU  completion of committed instructions only, in tag order
``R_SREQ_ID``       host scalar request id not outstanding
``R_SRSP_ID``       VPU  scalar response only for an outstanding id
``R_ORD_HOLD``      host ordering request stable while it waits
``R_MEM_IDLE``      VPU  ``o_mem_idle`` low in the cycle after the dispatch of a vector memory
                         instruction (not killed in that cycle)
``R_HOST_X``        both no X on host-port and translation valids and readies after reset
``R_XREQ_HOLD``     VPU  translation request held until ready with stable payload
``R_XLATE_LIMIT``   VPU  at most ``XLATE_OUTSTANDING`` translation requests outstanding
``R_XRSP_NONE``     host translation response only for an outstanding request
``R_APB_PHASE``     APB  PENABLE only with PSEL; one setup cycle; PENABLE low after PREADY
``R_APB_HOLD``      APB  PADDR, PWRITE, PWDATA, PSTRB, PPROT stable through the access phase
``R_APB_READY``     VPU  PREADY in every access phase (zero wait states)
``R_APB_X``         both no X on PSEL, PENABLE, PREADY after reset
=================== ==== =====================================================================

Each assertion can fire: the bench ``dv/tests/top_checker`` (test ``planted``, both
configurations) instantiates the checker alone with ``COUNT_ONLY`` = 1, drives a legal sequence
over every port (write and read bursts with their responses, two dispatches, resolutions, a
commit, a flush, a completion, scalar and ordering requests, four outstanding translations,
APB write and read, a quiesce) and expects no count; then, after a reset each, it plants one
violation of each rule and expects that rule's count to rise and no other. All 30 rules that
a two-state simulator can break fire on their planted violation and on nothing else, at both
configurations. The three X rules (``R_AXI_X``, ``R_HOST_X``, ``R_APB_X``) cannot fire in
Verilator, which has no X values (``--x-assign unique`` gives random bits); they are not
exercised here.

In the top-level tests at Sensor-Hub (all 46, run with the coverage build) the first version
of the checker fired only ``R_CPL_ORDER``, in 38 tests, and only because it compared the commit
and completion pointers, which meet both when nothing and when every tag is committed and not
completed; the IB and the scoreboard together hold 16 instructions, the whole tag circle at
Sensor-Hub. The rule now counts them, and the bench's legal sequence fills the tag circle
before it completes. No other rule fired in any top-level test. The corrected checker ran in
four Sensor-Hub top-level tests (``directed``, ``rand_s1``, which had fired ``R_CPL_ORDER``,
``rand_mem`` and ``trace_matrix``, in the uninstrumented build used for the slow-down figures):
no rule fired and all four passed. The other top-level tests and every Edge-DSP top-level
test have not run with the corrected checker yet.

CI run time
-----------

CI (``.ci/run``) runs ``make -k -j$(nproc) lint test elab coverage formal mutants`` on both
configurations; the aim is 30 minutes on 8 cores, the limit 120 minutes on 2 cores. Its output is
kept in ``build/ci.log`` and ``.ci/summary.py`` ends it with one ``N passed, N failed`` line
over all six targets: the test runner's tests (from the summary file it writes), the coverage
checks, one check per proof and per mutant (killed, proved equivalent or waived; a survivor
listed in doc/known-issues.rst is expected and counted in neither, as a listed failing test),
and lint and elab as one check each. A target that failed under make without a failed check of
its own, or whose summary line is missing, counts as failed, so a target that could not run
never passes. The line before it gives the passed/total count per target. Builds compile the
Verilator output at ``-O1`` (per-cycle code) and ``-O0`` (construction and initial values) and
no bench sets its own level; Verilator writes them in 8 compile groups per kind
(``--output-groups 8``, below).

Measured on 2 cores (the 120-minute limit): ``.ci/run`` in a fresh clone of commit 0903b27 (``git
clone`` of the branch, ``env -i`` with PATH, an empty HOME, ``CI=true``, FLOW_HOME and PDK_ROOT,
``taskset -c 6,7``: two cores that nothing else used while the other six ran other builds at a load
of about 28), under ``/usr/bin/time -v``: 79 min 46 s wall, 8,411 CPU seconds (7,974 user, 437
system), peak resident memory 3.2 GB (the largest single process); it ended with ``535 passed, 0
failed`` and exit status 0. Per target: lint 1/1, test 457/457 (the 10 listed failing tests ran as
expected failures), elab 1/1, coverage 30/30, formal 17/17, mutants 29/29 (26 killed, M06 proved
equivalent, M13 and M27 waived, M21 the listed survivor: that commit predates its proof). The
runner's totals: 4,240 s CPU of builds, 2,214 s of tests (467 tests), 53 shared objects compiled
once (166 s CPU) and copied 416 times; Edge-DSP ``top_vpu`` 106 s CPU of Verilator and 729 s of
compile, 74 tests in 739 s, Sensor-Hub ``top_vpu`` 74 s, 429 s, 61 tests in 319 s. ``make
mutants``: 1,065 s CPU of builds and 171 s of unmutated runs (its runner's totals).

Measured on more cores: ``/usr/bin/time -v bash .ci/run`` in a fresh clone of the merged tree
(empty HOME; the runner found 7 usable cores, one being held for a synthesis when the clone
was made): 15 min 4 s wall, 6,027 CPU seconds (5,729 user, 298 system), 2.7 GB peak, ``544
passed, 0 failed``, exit status 0; lint 1/1, test 466/466, elab 1/1, coverage 30/30 (2
listed), formal 17/17, mutants 29/29 (M24 the listed survivor). The estimate made before it
follows.

Latest: ``/usr/bin/time -v bash .ci/run`` in a fresh clone of the tree with the ordering tag
table's one ending event per instruction, the flow's macro check in ``make elab``, the LSU
bench's walk-based read attribution, the scoreboard's write-burst attribution by AW order, the
M24 and ``pip_wb`` k-induction proofs and the index reader's output ring (``env -i`` with PATH
only, an empty HOME, ``CI=true``, 8 cores with the machine otherwise idle): 18 min 53 s wall,
8,526 CPU seconds (8,133 user, 393 system), 2.7 GB peak, exit status 0, ``645 passed, 0
failed``; lint 1/1, test 564/564 (the listed failing tests ran as expected failures), elab 1/1,
coverage 32/32, formal 17/17, mutants 30/30 (26 killed, M06 and M24 equivalent, M13 and M27
waived).

Before that, on the tree with the store completion at the last W beat, the 256-beat read data buffer, the mended store walk end,
element address generator drain and load bus-error check, and the lane clock-gate, scan and FP
reduction changes (``env -i`` with PATH, FLOW_HOME and PDK_ROOT, an empty HOME, ``CI=true``, 8
cores with the machine otherwise idle): 17 min 50 s wall, 7,810 CPU seconds (7,450 user, 360
system), 2.7 GB peak, exit status 0, ``607 passed, 0 failed``; lint 1/1, test 527/527 (the
listed failing tests ran as expected failures), elab 1/1, coverage 32/32, formal 17/17, mutants
29/29 (26 killed, M06 equivalent, M13 and M27 waived, M24 the listed survivor). An earlier run of
the same tree less its last test and document changes, beside other builds, took 38 min 7 s.

Before that, on the tree with the RAM wrapper rule, register bank clock gates, index
chaining, strided and indexed segments and their tests: ``/usr/bin/time -v bash .ci/run`` in a
fresh clone (``env -i`` with PATH, an empty HOME, ``CI=true``; ``taskset`` to 6 cores, the
seventh held by a synthesis): 24 min 55 s wall, 8,300 CPU seconds (7,917 user, 383 system),
2.7 GB peak; lint 1/1, test 505/505 (the listed failing tests ran as expected failures), elab
1/1, coverage 32/32, formal 17/17, mutants 29/30: M24 survived because its equivalence proof no
longer closes on the changed load aligner, which was then listed; ``make -k -j6 mutants`` alone
in a fresh clone of the tree with that line (same environment): 8 min 5 s, 1,702 CPU seconds
of user time, exit status 0, 26 killed, M06 equivalent, M13 and M27 waived, M24 the listed
survivor.

Estimate for 8 cores (made before that run): 8,411 CPU seconds over 8 cores are about 18 minutes. The longest
chain is the Edge-DSP ``top_vpu`` build and its tests: its Verilator run is one thread (106 s CPU
here), its compile takes 729 CPU seconds in units that run in parallel (their longest was not
measured), and its longest test (``trace_ldst_stride_index``, 166 s) starts when it is linked, so
the chain is about 10 minutes after the traces (about 6 minutes here, beside lint and elab, before
the runner starts; less on 8 cores) and the run about 18 to 20 minutes on 8 cores, within the
30-minute aim.

Before (commit 1d8862f, the same command on 8 cores with one synthesis beside it): 33 min 33 s
wall, 11,312 CPU seconds; the runner's totals 6,853 s CPU of builds, 2,328 s of tests (465
tests), 53 shared objects (180 s); Edge-DSP ``top_vpu`` 137 s Verilator and 1,394 s compile
CPU, Sensor-Hub ``top_vpu`` 78 s and 1,081 s. ``make mutants`` and ``make coverage`` did not run
to the end in it (a new test failed, not yet listed); ``make -j4 mutants`` alone took 2,335 CPU
seconds, so the suite cost about 13,700 CPU seconds (about 115 minutes on 2 cores, not run).

What changed: compile units. Every C++ compile unit of a build first loads the build's precompiled
header (Verilator's ``__pch.h``, the model's class declarations): 125 MB at the Sensor-Hub ``lsu``
bench, where an empty unit with it takes 1.6 s CPU. Verilator wrote 173 units for that bench and
about 230 for ``top_vpu``, so loading the header was about half of every compile. The runner now
passes ``--output-groups 8``: Verilator concatenates its output files into 8 units per kind
(per-cycle code, construction) beside the files it keeps apart; the simulator is the same code.
Measured by hand (Verilator with the runner's options, then ``make -j3`` of its output, user +
system CPU, loaded machine): Sensor-Hub ``lsu`` 29 units, 265 s (about 540 s with 173 units in the
run above); Sensor-Hub ``perm`` 31 units, 137 s against 75 units, 173 s, on the same tree. In the
2-core run the compile CPU of the builds fell by 38% (4,240 s against 6,853 s CPU of builds in the
runner's totals; Edge-DSP ``top_vpu`` 729 s compile CPU against 1,394 s). Eight groups keep a unit
per core of an 8-core machine for the longest build.

Weighed and not changed:

- Coverage builds: the test builds already are the instrumented builds (``--coverage-line``),
  and ``make coverage`` reads the data files of ``make test``'s runs (it runs only tests whose
  data is missing or older than their build), so one build set serves both and ``make
  coverage`` alone still runs. Cycle counts, hence benchmark figures, do not depend on the
  instrumentation: the Sensor-Hub ``lsu`` bench built with and without ``--coverage-line``
  (otherwise the same options) printed identical logs, cycle stamps and counts included, for
  ``perf`` (its figure: R busy 32.3%, 384 beats in 1,189 cycles), ``unit``, ``strided``,
  ``indexed`` and ``sbackpres`` (run by hand). Instrumentation costs 14% of that bench's
  compile (265 s against 229 s CPU).
- Mutant builds reusing the test builds: the mutants' copy of the tree differs from ``rtl/`` in
  30 guarded lines. Building the Sensor-Hub test benches from it would make ``make test`` and the
  coverage figures measure that copy instead of ``rtl/`` (with 30 branch arms never taken), so
  the 10 mutant builds stay separate and uninstrumented; the compile groups halve them too.
- ``--output-split`` (the size of the units Verilator keeps apart), the C++ levels (already
  ``-O1`` and ``-O0``), ``--hierarchical`` and ``--threads`` (not wanted): unchanged.
- Shorter tests: none. The longest, Edge-DSP ``top_vpu/trace_ldst_stride_index`` (166 s in the
  8-core run), replays a fixed program's Spike trace and is long because strided accesses are
  not coalesced (a listed issue); the next ones take under 40 s.

Coverage data files of size zero: every top-level test creates an empty
``build/<config>/top_vpu/<test class>_<seed>.cov.dat`` (``set_coverage_file()`` of
``dv/tests/top_vpu/test_base.sv`` opens it to find out whether the folder exists, and the runner's
``+verilator+coverage+file+`` then names the file the data goes to); the mutants' top-level runs
make more of them. In the 2-core run 133 files had size zero, all such names, none the data file of
a test; ``make coverage`` reads only ``<test>.cov.dat``, so the figures are not affected.

Every test of every ``tests.list`` still runs, from random initial state (``--x-initial unique
--x-assign unique``, ``+verilator+rand+reset+2``) with assertions on. The figures below are
those of the earlier three-target suite and say where the time went then.

How the runner spends the machine (``dv/run_tests.py``). Each bench build is a Verilator run
followed by a C++ compile of its output by make. The Verilator runs, the compiles of both
configurations and the test runs share one pool of job slots: make's jobserver under ``make
-jN`` (the test recipe takes part in it, so lint, traces and elab jobs use the same slots), or
``-j`` slots when the runner is called directly; a compile's make takes further slots for its
parallel jobs as they free up. Work starts longest first (a bench's estimate is the size of the
sources its ``tb.f`` lists, which puts ``top_vpu``, ``lsu``, ``seq_cluster`` and ``perm`` first),
and a bench's tests start as soon as its simulator is linked. Objects compiled from outside the
Verilator output (the Verilator run-time library, the reference model, the coverage helper) are
compiled once per distinct compiler command and copied into the other builds; an object is
shared only if its dependency list names nothing in the Verilator output folder. Two builds
whose Verilator output is identical (today the Edge-DSP and Sensor-Hub builds of
``common_icg``, ``common_secded`` and ``common_skid``, whose benches do not read the
configuration package) are compiled once and both run their tests on that simulator. No two
benches have the same top module and file list, so no build is shared between benches.

Figures. The runner prints, before its ``N passed, N failed`` line, one ``times:`` line per
build (Verilator run and compile: wall seconds and CPU seconds of the process and all it
waited for; number of tests and the sum of their run times) and totals; ``make test`` prints the
same lines.

- Before (CI run of ``.ci/run`` on an 8-core machine that also ran other builds, the runner
  then in use: builds in name order, eight at a time with one compile job each, tests only after
  the last build): 31 minutes, 87 CPU minutes (user). The 50 builds add up to 5,768 s of build time,
  the 300 tests to 310 s of run time; the longest test takes 17 s (``trace_int_arith`` at
  Edge-DSP). Shares of the build time: ``top_vpu`` 25 % (Edge-DSP 932 s, Sensor-Hub 489 s),
  ``seq_cluster`` 12 %, ``lsu`` 9 %, ``perm`` 7 %, the eight ``common_*`` benches 15 %, the other
  13 benches 33 %. The Edge-DSP ``top_vpu`` build started among the last and compiled with one
  job, so it set the length of the run.
- Fixed cost of every build: the Verilator run-time library (``verilated.cpp``,
  ``verilated_timing.cpp``, ``verilated_threads.cpp``) took 16 s CPU per build, about 800 CPU
  seconds over the 50 builds; the reference model's sources (about 24 s CPU) were compiled again
  by each of the 30 builds that link them.
- ``top_vpu`` at Edge-DSP (measured alone, ``-j 3``): the Verilator run takes 375 s CPU on one
  thread and writes 230 C++ files, 98 MB, half of it (48 MB in 147 files) ``__Slow`` code
  (construction and initial values). Every bench whose ``tb.f`` passes ``-CFLAGS -O2`` (14 of
  25, ``top_vpu`` among them) compiles that code at ``-O2`` too, instead of Verilator's
  unoptimized default for it, because ``-CFLAGS`` comes after the optimization level on the
  compiler's command line.

Measured with the runner as it is now (``python3 dv/run_tests.py -j 3 --bench common_ram
--bench perm --bench top_vpu``, on a machine shared with other builds at a load of about 30 on 8
cores, so wall times are about four times those of an idle machine and CPU seconds are the
figures to compare; 86 tests passed, 0 failed):

======================= ============== ============ =========================
build                   Verilator run  C++ compile  tests (sum of run times)
======================= ============== ============ =========================
Edge-DSP ``top_vpu``    359 s CPU      1,280 s CPU  35 (115 s)
Sensor-Hub ``top_vpu``  59 s CPU       970 s CPU    29 (59 s)
Edge-DSP ``perm``       26 s CPU       213 s CPU    8 (35 s)
Sensor-Hub ``perm``     17 s CPU       186 s CPU    8 (16 s)
``common_ram`` (each)   2 s CPU        12 s CPU     3 (2 s)
======================= ============== ============ =========================

The 28 objects from outside the Verilator output took 109 s CPU once and were copied 28 times
instead of compiled. The eight ``common_*`` benches at both configurations (16 builds, three of
them sharing their twin's compile; 42 tests) took 180 s CPU of builds in all (164 s for the
builds, 16.5 s for the one shared run-time library); with the earlier runner each of these
builds compiled the 16 s of run-time library again. The Edge-DSP
``top_vpu`` build is the longest chain of the run: its Verilator run is one thread of 359 s
CPU (six times that of Sensor-Hub) and its compile cannot start before it ends.

C++ optimization level, one file each of the Sensor-Hub ``top_vpu`` output compiled alone:
``__Slow`` code (1.3 MB) 9.6 s CPU at ``-O2`` (what the benches' ``-CFLAGS -O2`` gives now),
6.5 s at ``-O1``, 5.7 s at ``-O0`` (Verilator's default for that code); other code (1.3 MB)
23.8 s at ``-O2``, 12.8 s at ``-O1``, 18.0 s at ``-Os``. The whole Sensor-Hub ``top_vpu``
output compiled with ``OPT_FAST=-O1``, ``OPT_SLOW=-O0`` and without the bench's ``-O2`` (make
``-j2`` in a copy of the output folder): 603 s CPU, against 970 s for the compile at the current
levels without the objects it shared; its 29 tests, run one after another on that simulator,
all passed, in 63 s against 59 s. Not applied: the benches' ``-CFLAGS -O2`` in their ``tb.f``
files overrides the runner's levels.

Profile of the Edge-DSP ``top_vpu`` Verilator run (``--stats``, same options): of 962 s wall
(296 s CPU), 753 s are one stage, ``dfg-breakCycles`` (the data-flow-graph optimizer's breaking
of combinational cycles); every other stage takes under 18 s. At Sensor-Hub the whole run takes
59 s CPU. With ``-fno-dfg`` the run takes 72 s CPU but stops on eight UNOPTFLAT warnings
(circular logic through single vectors whose bits feed each other) in ``pip_lzc``,
``pip_fma_csa`` and ``pip_popcount``: the cycles that stage breaks.

After: ``.ci/run`` in a fresh clone (empty HOME, 8 cores, no other builds running), with the
suite grown to 405 tests: 17 min 2 s wall; the runner's totals: 6,255 s CPU of builds, 891 s of
tests, 50 shared objects compiled once (172 s CPU) and copied 316 times. The aim of ten minutes
is missed (listed in doc/known-issues.rst).

Not done: a change of Verilator's optimizations (``-fno-dfg``).

Formal
------

``make formal`` (``dv/formal/formal.mk``) proves the assertions at the end of seven RTL modules
with SymbiYosys. A proof file ``dv/formal/<block>.sby`` reads the module and its harness
``dv/formal/fv_<block>.sv`` with ``read_slang``; the harness drives every input of the module
freely, except the constraints stated below, and starts in a reset cycle (reset stays free
afterwards, so reset under traffic is covered). The proved properties are the module's own
concurrent assertions, which the Verilator tests also run: each is one expression
(``assert property (@(posedge i_clk) disable iff (!i_rst_n) <expression>)``), since the formal
reader takes neither implications nor sequences, ``$onehot0``, ``$isunknown`` or array elements
in an assertion. X checks are left out of the formal model (``ifndef FORMAL``; it is
two-valued). Order and loss properties use a watched entry: a checker that follows one entry
from its push to its pop, with a count of the entries ahead of it; in simulation it watches the
next entry whenever it watches none, in the proof the choice is free (``anyseq``, under
``ifdef FORMAL``), so every entry can be the watched one. Every proof script counts the
assertions that reached the model (``select -assert-count``) and stops if one is missing: the
reader defines ``SYNTHESIS`` by default, which would drop the assertion sections silently, so
the common cells and ``pip_vrf_arb`` are read with ``-U SYNTHESIS``.

The common cells import no configuration package, so they are proved once, at small
parameters; ``pip_vrf_arb`` (word width from the configuration) and ``pip_wb`` (lane count, word
width) are proved per configuration in ``CONFIG``. A proof that fails, is undecided (induction
fails while the base case passes) or exceeds its ``timeout`` fails the target; the target
prints one line per proof with its method and time.

=================== ======= ====================== ========================================= ==========
block               asserts engine                 method                                    time (s)
=================== ======= ====================== ========================================= ==========
pip_arb_rr          14, 16  smtbmc yices           k-induction, depth 4; N = 4 advancing     1, 1
                                                   on every grant, N = 5 on accept
pip_arb_age         9, 12   smtbmc yices           k-induction, depth 3 (combinational);     1, 3
                                                   N = 5 and 8, 3-bit ages
pip_fifo            7 or 8  smtbmc yices           k-induction, depth 6; DEPTH 1, 3, 4,      1 to 3
                                                   each with and without fall-through,
                                                   4-bit data (six proofs)
pip_skid            4       smtbmc yices           k-induction, depth 6; 4-bit data          below 1
pip_credit_cnt      5, 4    smtbmc yices           k-induction, depth 4; 5 credits with      below 1
                                                   returns of 0 to 3, 3 credits with
                                                   returns of 0 or 1
pip_vrf_arb         21      smtbmc bitwuzla        k-induction, depth 1 (combinational);     9, 8
                                                   the configurations' 13 requesters, 8
                                                   ports, 4 banks, 8 scoreboard entries
pip_wb              72      smtbmc yices           k-induction, depth 2, with the harness's  21, 10
                                                   invariants (below)
=================== ======= ====================== ========================================= ==========

Times: wall seconds from the start of each proof file's run to the end of the proof, as
``make -j3 formal`` printed them (both configurations or tasks; Edge-DSP or the first task first
where two figures; the tasks of one file run in parallel), on an 8-core machine shared with
other builds at a load of about 3. The whole target took 27 s wall (63 s user CPU of the make,
sby and solver processes); the ``pip_wb`` proofs set that length. Yices did not decide
``pip_vrf_arb`` within 5 minutes, nor ``pip_arb_age`` at N = 13 within 10 (the property that
some requester is granted needs a transitivity argument over all requesters); bitwuzla proves ``pip_arb_age`` at N = 13 in 60 s, which is not in the target
(N = 13 occurs only in the reference logic that the VRF arbiter's assertions used before).

Properties, by block:

- ``pip_arb_rr``: grant one-hot, a subset of the requests, present exactly when a request is,
  index matching the grant; the priority mask is a pointer; after an advancing grant to g the
  pointer is g + 1; no requester before the granted one in round-robin order from the pointer
  requests; a requester that keeps requesting loses at most N - 1 advancing cycles (the bound
  is stated with the remaining distance to the pointer, which makes it inductive).
- ``pip_arb_age``: one-hot, subset, present exactly when a request is, index; no requester that
  is older than the granted one, or as old with a lower index, requests.
- ``pip_fifo``: no store while full, no pop of a stored entry while empty, count range, flags
  consistent with the count, write pointer count entries after the read pointer, pop valid
  exactly when an entry is stored or passes through; watched entry kept in its slot with its
  data, and popped with its data after exactly the entries ahead of it (order, no loss, no
  duplication). Harness: push, pop, flush and data free (``CHECK_PUSH`` and ``CHECK_POP`` off;
  they only add assertions on the environment).
- ``pip_skid``: output held and stable while stalled, skid entry only behind an output entry,
  watched entry kept with its data and delivered after exactly the entries ahead of it.
- ``pip_credit_cnt``: no take without a credit, no return beyond ``CREDITS``, count range,
  ``o_avail`` consistent, conservation (count plus credits taken and not returned, counted
  separately, equals ``CREDITS``). Harness: the downstream resource takes only while
  ``o_avail`` and returns at most the credits it holds, in any grouping.
- ``pip_vrf_arb``: the port winners equal the oldest active request of each logical port, and
  the grants the oldest port winner of each bank, against a reference written from the
  specification with ages from the subtract ``(sb_id - head) mod SB_DEPTH`` (the design orders
  without it); conflict flags are the port winners not granted; the oldest active request is
  granted; no grant without an active request; at most one grant per logical port and per bank;
  each bank's read enable and word are those of its grant. All request fields, the head and the
  enable are free. The registered grant stage of ``pip_vrf_ctrl`` is not proved: it is one
  register of the grant inside a 583-line module with the slices, init, ECC logging and MBIST,
  whose assertion section is not part of this work.
- ``pip_wb``, allocation and credits: per source, no push into a full queue; the queue's head
  valid and full flags follow its token count (pushes minus pops, counted in the assertion
  section); the tokens in the queue plus the credits on their way back never exceed the queue
  depth (conservation with the source's counter); no pop of an empty queue; a head taken by at
  most one channel; the oldest head of each bank (ties to the lower source) is taken; a watched
  token stays in its queue until it leaves and, in the next cycle, is written on its bank's
  channel with its instruction, word, write enable and last flag, with its credit pulse (order,
  no loss, no duplication); per channel, at most one grant, only to a head of its bank, and the
  channel register holds a word of its bank. Harness: each source's credit counter (resets to
  ``resq_depth(s)``, a push takes one, ``o_res_credit`` returns one, no push without a credit);
  token control fields (instruction, word, lane enables, last), the allocation and the head
  free; data, old destination, byte enables, flags and scalar result zero (no property reads
  them; the merge and the encoder are checked by the ``wb`` bench). The proof reads the design
  as synthesized (``SYNTHESIS`` defined) with ``FORMAL`` defined, which keeps ``pip_wb``'s checks
  and leaves out those of ``pip_wb_resq`` and ``pip_wb_retire`` (they use implications).
  The harness (``dv/formal/fv_wb.sv``) adds four invariants per source, read by hierarchical
  name from ``pip_wb_resq`` and from ``pip_wb``'s assertion section (formal only, no port of
  the design), which make the assertions inductive: occupancy (the queue's head valid flag plus
  its body count equal the checks' token count; the body holds words only behind a head and
  never more than its size), body pointers (the write pointer is the read pointer plus the body
  count, modulo the body size), credit conservation (the source's credits, the tokens in the
  queue and the credit pulse on its way back add up to the queue depth) and the watched token's
  record (its instruction, word, write enable and last flag are in the slot of its position:
  the head, or the body word after the read pointer, read from the flop array or the macro
  model's tiles). The invariants are proved with the assertions, not assumed. A guard counts
  the 72 assertions (52 of ``pip_wb``, 20 of the harness) before the proof. The harness repeats
  ``pip_wb_resq``'s record width and field order: a change of the queue's record layout makes
  the proof fail to elaborate or fail, never pass wrongly.

Planted faults. Each proof was shown to fail: one fault per block, put into a private copy of
the repository under ``/tmp`` and proved with the same proof file (no switch in the product):

=================== ========================================================= ===========================
block               fault                                                     result
=================== ========================================================= ===========================
pip_arb_rr          the mask after a grant keeps the granted requester        FAIL ``a_ptr_update``,
                    (``~(grant - 1)`` for ``~(grant | grant - 1)``)           step 3
pip_arb_age         ties go to the higher index (``<`` for ``<=``)            FAIL ``a_oldest``, step 2
pip_fifo            entries written at the read pointer                       FAIL ``a_watch_kept``,
                                                                              step 4
pip_skid            the output register loads the input over a parked entry   FAIL ``a_watch_kept``,
                                                                              step 5
pip_credit_cnt      takes not subtracted                                      FAIL ``a_conservation``,
                                                                              step 3
pip_vrf_arb         a request loses to every other port's same-bank winner    undecided: induction
                    (the age condition of the bank stage dropped)             fails on ``a_bank_stage``
pip_wb              a credit pulse for every valid head, popped or not        FAIL ``f_credits``
                                                                              (induction; bounded
                                                                              trace at step 4)
pip_wb              ages reversed (``head - sb_id``): youngest first          FAIL ``a_oldest_taken``
                                                                              (induction; bounded
                                                                              trace at step 3)
pip_wb              the PERM queue's write pointer wraps to word 1            FAIL ``f_pointers``
                                                                              (bounded trace at
                                                                              step 14)
=================== ========================================================= ===========================

The ``pip_wb`` faults are in the credit return, the allocation and a queue body's pointers;
the bounded proof of depth 16 that the k-induction proof replaced passed with the pointer
fault. The ages
fault first passed the proof: the oldest-first check used the allocation's own age signals, so
the fault changed the check with the design; the check now computes the ages itself, and the
same fault fails. The ``pip_vrf_arb`` proof has depth 1, whose base case sees only the reset
cycle, so its fault shows as a failed induction step (undecided, which fails the target), not
as a trace from reset.

Equivalence (``make eqy``, not part of ``make formal``): ``pip_lzc``, ``pip_popcount`` and
``pip_fma_csa`` were rewritten with per-level vectors (:doc:`units/common`, "Structure of
pip_lzc, pip_popcount and pip_fma_csa"). ``make eqy`` takes their version at ``EQY_BASE``
(default the commit before the rewrite) from the repository history and proves each
equivalent to the current file with eqy (``dv/formal/cell.eqy``: internal names purged, one
partition per output, SAT) at the parameter sets the design instantiates at both
configurations and a few small odd ones (21 runs, listed in ``formal.mk``). Result: all 21 equivalent to the version at ``b90e3eb``,
3 min 46 s wall for the target (same machine and load). ``dv/formal/cell.eqy`` groups all
outputs into one partition proved by sby with abc pdr; with per-bit partitions and eqy's SAT
strategy the 108-bit, 28-row carry-save tree did not finish within ten minutes. A planted
difference (a subtract for an add in ``pip_popcount``, in a copy) fails: ``Failed to prove
equivalence of partition pip_popcount.o_count``.

Units
-----

Each unit's engineer adds a section here: the unit's bench in ``dv/tests/<bench>``, what its
tests drive and check, and the cover points.

RAM wrappers (pip_ram_1r1w, pip_ram_1rw: ``dv/tests/common_ram``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bench ``dv/tests/common_ram`` (``tb_common_ram``), written from :doc:`units/common` ("RAM
wrappers", "Flop or macro"). ``common_ram_test`` checks ten wrappers with a full-width MBIST word
(1R1W 2x5, 16x72, 64x64, 128x64, 24x200; 1RW 2x5, 16x72, 128x64, 300x40, 1000x39) cycle by cycle
against a word-array model. ``common_ram_slice_test`` checks eight 1R1W wrappers with an MBIST word
narrower than the RAM word, on both sides of the rule's threshold: flops 8x34 (``MBIST_W`` 10, four
slices, the last of 4 bits), 64x8 (3: three slices, the last of 2 bits), 6x140 (128: two); macros
8x35 (7: five slices), 64x9 (3: three), 9x144 (128: two, four fakeregfile_32x46), 16x72 (32: three,
the last of 8 bits), 24x200 (64: four, the last of 8 bits). 8x34 (272 bits) and 8x35 (280 bits)
sit on either side of fakeregfile_32x46's 272.3 bits that pay, 64x8 and 64x9 on either side of
fakeregfile_64x64's 513.6. The model: an MBIST write stores the MBIST word repeated over the RAM
word whatever its slice index and does not change ``o_rdata``; an MBIST read sets the slice index
(0 after reset); ``o_mbist_rdata`` is in every cycle slice k of ``o_rdata`` (zero above the word);
the functional port as in ``common_ram_test``; scan enable blocks both ports. A directed pass
writes every row through MBIST and reads every slice of every row; then random runs of 1 to 12
cycles of functional, MBIST, scan (random enables on both ports) and idle cycles, so functional
and MBIST accesses follow each other in both orders, with a reset in the middle. Every slice must
be read at least twice per row on average, and the traffic must contain both switches.
``common_ram_rule`` computes the flop/macro rule from the specification's figures (0.77 um^2 per
flop bit; footprints 209.7, 395.5 and 464.7 um^2 of the table; the cheapest macro set at least
WORDS deep, first on a tie; macros always above 4,096 bits) and compares it with
``pip_ram_pkg::ram_macro_select`` and ``ram_use_macro`` for every WORDS 2..300 x WIDTH 1..300
(89,700 geometries: 83,542 macros, 6,158 flops, no mismatch), against every RAM of the table
"Where the rule puts the RAMs" (implementation, macro and copy count at both configurations), and
for the slice instances' intended sides.

============= ==========================================================================
test          result (Sensor-Hub; Edge-DSP the same RAMs)
============= ==========================================================================
random_s1/s2  6,000 random cycles per wrapper after the fill; slice wrappers: about 6,000
              cycles compared each, 1,200 to 1,350 MBIST writes, 450 to 600 scan cycles
random_long   40,000 random cycles per wrapper
============= ==========================================================================

Planted faults (a scratch copy of ``rtl/``, faults behind a run-time guard, Sensor-Hub,
``random_s1``): all caught.

=================================================================== ========================
fault                                                               first report
=================================================================== ========================
slice index from the address bits one below the slice bits          o_mbist_rdata (26,224)
MBIST write data not repeated (zero-extended)                       o_mbist_rdata (40,291)
slice index reset to 1                                              o_mbist_rdata after the
                                                                    reset (40)
scan enable does not block an MBIST write                           o_mbist_rdata, o_rdata
scan enable does not block a functional read                        o_mbist_rdata, o_rdata
fakeregfile_32x46 footprint 200.0 um^2 in ``pip_ram_pkg``           rule: 6 x 44 and 21 more
flop limit ``>=`` 4,096 bits instead of ``>``                       rule: 256 x 16
=================================================================== ========================

VRF (pip_vrf_ctrl, pip_vrf_slice)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bench ``dv/tests/vrf`` (``tb_vrf``): one ``pip_vrf_ctrl`` and one ``pip_vrf_slice`` per lane,
connected as in ``pip_top``. Written from :doc:`units/vrf`. ``vrf_model`` is a port-level model:
the stored codeword of every (lane, word), the v0 copy, the two-stage read arbitration (port
winner, then bank winner; oldest first by ``(sb_id - i_sb_head) mod SB_DEPTH``, ties to the lower
requester index), SECDED decoding with ``secded_model`` (an independent implementation of the
code of :doc:`units/common`), the ECC event choice (doubles first, then lowest
``lane * NBANKS + bank``) and the error injection. ``vrf_test`` drives the 13 requesters (each
request held until granted, random role, age, word, with a preference for recently written
words and v0 words), a moving ``i_sb_head``, and the 4 write channels (at most one per bank,
random channel-to-bank assignment, random lane enables including none). Checked every cycle:
``o_rgnt`` (cycle t), ``o_rprog`` (t+1), ``o_rrsp`` valid and corrected data (t+2; a read
granted in the cycle of a write returns the old word), ``o_bank_conflict_cnt`` (t+2),
``o_ecc_evt``, ``o_ecc_single_cnt``, ``o_ecc_double_cnt`` (t+3), ``o_einj_done`` (t), ``o_v0``
(every cycle after init), ``o_init_done`` (low for BANK_ROWS cycles after every reset).

============= ==========================================================================
test          stimulus and result (Edge-DSP; Sensor-Hub similar)
============= ==========================================================================
random_s1/s2  20,000 / 40,000 cycles, request and write rates changed every 500 cycles,
              3 % of written lane words with one or two flipped code bits, armed
              injections (one or two bits), a reset under traffic in the middle; all
              words read after init (zero from random initial RAM state). s2: 115,216
              grants, 134,416 bank conflicts, 7,254 single and 7,400 double errors read,
              178 injections, 5,586 v0 writes
conflict_all  every assignment of the 8 logical ports to the 4 banks (4^8 = 65,536
              patterns), all requests in one cycle, second requesters on the shared
              ports 6 and 7 at random, random head: 570,992 grants checked
ecc_s1        40 % of written lane words flipped, positions walking over all 72 bits,
              single then double; the test fails unless a single error at each of the
              72 positions and a double error with each position was read back
              (48,297 single, 49,065 double errors read)
mbist         MBIST write and read of every row of every RAM, selects outside the VRF
              (read data zero), rows at or above BANK_ROWS (not written), requests held
              during MBIST (never granted), v0 copy unchanged; then every word read
              functionally (580 MBIST reads)
============= ==========================================================================

Not covered: scan enable (tied low); a read at a row at or above BANK_ROWS is not checked
(the unit document does not say what ``o_mbist_rdata`` shows then; the design shows zero).

Writeback (pip_wb)
~~~~~~~~~~~~~~~~~~

Bench ``dv/tests/wb`` (``tb_wb``), written from :doc:`units/wb`. ``wb_model`` is a cycle model of
the five result queues (a token pushed in cycle t is a head from t+1), the channel allocation
(channel c takes the head with ``word[1:0] == c`` of the smallest age, ties to the lower source),
the write cycle a+1, the retirement table (allocation, flags ORed at the end of the write cycle,
done with ``last``) and the completion one cycle after retirement. ``wb_test`` plays the scheduler
(allocation in order, at most SB_DEPTH instructions, ``i_sb_head`` = retire pointer) and the five
sources (each executes its instructions in order and pushes only with a credit; rates change
every 400 cycles, so instructions finish out of order across sources). Tokens: runs of
consecutive EGs, runs in one bank, random words; random data, old data, ``be_new``, ``be_one``,
lane enables (all, some, none), fflags, vxsat, xres; completion-only instructions; random
``partial`` and ``xres`` flags. Checked every cycle: ``o_vrf_wr`` (valid, word in bank c, lane
enables, every enabled lane's codeword = the independent SECDED code of the per-byte merge),
``o_wprog``, ``o_res_credit``, ``o_retire_valid``/``o_retire_sb``, ``o_cpl`` (tag, partial, OR of
fflags and vxsat, xres_valid, xres); completions in allocation order and none missing at the
end. A reset in the middle of traffic restarts everything.

``wb_mbist_test`` (``+mbist=1``) runs first, on the idle unit after a reset, through the test
ports of :doc:`units/wb` ("Ports"): the body of source s has ``resq_depth(s) - 1`` rows of the
record width of the common-cells specification's placement table (140, 145, 144, 144, 139 bits at
Sensor-Hub; 271, 276, 275, 275, 270 at Edge-DSP), the row in the low address bits and the slice
index in the bit above (bits 3, 3, 4, 4, 2: :doc:`integration`, "Ports"). Every row of every body
is written (random slice index, which a write ignores), then every slice of every row is read; a
march C- (up w P; up r P, w ~P; down r ~P, w P; down r P) per body over the backgrounds all-zero
and 0x55..55 reads every slice; 3,000 random cycles (body, row, slice, read or write, idle, scan
cycles with random MBIST enables). Checked every cycle: ``o_mbist_rdata`` = slice k of the body
read data of the queue of the last MBIST access (zero above the word), from that queue's first
read on; no VRF write, write progress, credit, retirement or completion. After a reset the
traffic test runs on the unit. Not seen here: the slice index's reset value (every read sets
it; ``common_ram`` checks it).

============= ==========================================================================
test          result (Edge-DSP)
============= ==========================================================================
mbist         3,721 cycles of MBIST checked, 331 to 467 reads and 198 to 266 writes per
              body (two slices each at both configurations), 309 scan cycles; then 10,000
              cycles of traffic
random_s1     20,000 cycles: 2,340 instructions, 17,307 tokens, 15,353 VRF writes,
              1,493 instructions done before an older one, 2,755 heads that waited for an
              older head of their bank
random_s2     60,000 cycles: 7,662 instructions, 55,922 tokens, 49,607 writes, 4,958 done
              out of order, 10,932 bank waits, 741 source-cycles with no credit left
============= ==========================================================================

VALU lane (pip_valu_lane)
~~~~~~~~~~~~~~~~~~~~~~~~~

Bench ``dv/tests/valu`` (``tb_valu``), written from :doc:`units/valu`. ``valu_ref`` maps each
micro-op to the RVV instruction whose element semantics it implements and lets the reference
model execute it over DPI without commit (a probe): lane word ``a`` as lane 0 of vs2, ``b`` of
vs1, ``ebit`` as v0, vl = the lane's element count, ``vxrm`` from the request; widening as
``vw*.vv`` (``a_ext`` = 1) or ``vw*.wv`` (``a_ext`` = 0) at half the width, extension as
``vzext/vsext.vf2/4/8``, narrowing as ``vn*.wv``, mask logicals at vl = 64, vid at LMUL 8 read at
element ``ebase``; vrsub and vmsgt(u) through the swapped-operand equivalents. Per-element vxsat
comes from one probe per element. ``valu_test`` sends every ``pip_valu_op_e`` at every legal
micro-op width and operand shape, 40 (s1) or 80 (s2) items each, shuffled with idle cycles, then
3,000 / 6,000 random items back to back. Operands are biased to per-element corner values (0,
1, most negative, most positive, all ones, small shift amounts). Checked: ``o_rsp.valid`` exactly
in cycle t+2 of each request and never otherwise, data (narrowing: packed in [31:0], [63:32]
zero; not for compare/carry ops), ebit, vxsat restricted to ``eact``, fflags zero; the test fails
if an (op, SEW) pair was not checked. Results: 12,440 (s1) and 24,880 (s2) micro-ops checked on
each configuration.

Sequencer (pip_seq, ARITH0)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bench ``dv/tests/seq`` (``tb_seq``), written from :doc:`units/seq`: ``pip_seq #(CH = 0)`` with one
``pip_valu_lane`` per lane. ``seq_gen`` draws encodings of every VALU group (OPIVV/OPIVX/OPIVI,
OPMVV/OPMVX: integer, carry, compare, merge/move, widening and .w, narrowing, extension, fixed
point, mask logical, vid, vmv.s.x, vmv<nr>r), a random vtype (SEW 8..64, LMUL 1/8..8, vta,
vma), vl biased to 0, 1, VLMAX, VLMAX-1 and EG edges, vstart biased to 0, vl, beyond vl and EG
edges, vxrm, the mask bit and aligned registers; the reference model decodes each one and only
legal ARITH0 instructions are kept; the issue payload is built from the model's ``pip_dec_t``.
The model executes each instruction in program order on the same register state as the bench
VRF (random initial contents). ``seq_test`` plays the scheduler (in-order issue, at most
SB_DEPTH executing), the scoreboard (hazard responder: a micro-op may proceed only if no older
executing instruction still has to write a word it reads or writes, plus the v0 rule, plus
random stalls), the VRF (random grants per role, data two cycles after the grant, writes visible
from the next cycle, v0 copy) and the writeback (per-byte merge, result credits back after 1 to 4
cycles). Every token is checked: it belongs to the oldest executing instruction, words in
increasing order, lane enables all ones, the merged word equals the model's value of that EG
after the instruction, no word the model does not write and none missing at ``last``, vxsat OR
equal to the model's, fflags and xres zero; an instruction with no body element sends exactly one
completion token; ``o_idle`` at the end.

============= ==========================================================================
test          stimulus and result (Edge-DSP)
============= ==========================================================================
random_s1/s2  3,000 / 6,000 instructions, grant, issue and hazard-pass rates changed
              every 300 cycles. s2: 20,895 words checked; all 57 operations, 217
              (operation, SEW) pairs, 7 LMUL values, 4 policy pairs, 1,147 empty
              instructions, 1,035 masked, 1,033 with 0 < vstart < vl
latency       one instruction at a time into an idle sequencer with no stall: issue to
              first hazard request 2 cycles, hazard check to first token 7 cycles (5
              without a vector read) for NORM instructions (282 checked; measured at
              ``VRF_RD_LAT`` = 2, not rerun at 3)
throughput    300 independent vmseq.vv at LMUL 2..8 back to back with no stall: 2,692
              micro-ops in 2,692 hazard-stage cycles (one per cycle across instruction
              boundaries)
============= ==========================================================================

Not covered: the throughput of emitting micro-ops (limited by ``RES_CREDITS`` = 4, see
:doc:`units/seq`), ARITH1/ARITH2 instances.

Sequencer with the shared cluster (``dv/tests/seq_cluster``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bench ``tb_seq_cluster``: ``pip_seq`` as ARITH1 and ARITH2 with one ``pip_cluster_lane`` per
lane and ``pip_cluster_a1`` (``cl_test``, on ``seq_test``'s scheduler, VRF and writeback
stand-ins). The hazard answers come from ``cl_sb``, the scoreboard as :doc:`units/sched` gives
it: per executing instruction a write range and three read ranges in VRF words from the
decoded fields, a write pointer moved by its tokens and in-order read pointers moved by its VRF
grants; a micro-op waits while an older live instruction has not written a word it reads or
writes (RAW, WAW), has not read a word it writes (WAR) or breaks a v0 rule. The answer is the
conjunction of that model and ``seq_test``'s exact-word RAW/WAW check (which also holds a v0
writer behind an older masked instruction with an empty body); the run reports the requests
held by a WAR hazard alone. Every lane response of the functional-unit bus is checked against the reference model element by element: ARITH2 with
``pip_model_fu_pkg::fp_expect``, ARITH1 with the multiplier and divider benches' references
(``imul_ref``, ``div_ref``: the RVV instruction each micro-op implements, probed in the model
over DPI), on the active elements (data, vxsat of the multiplier, fflags of the divider). In the
random mode two ARITH1 instructions in 100 are forced, on a register that no issued instruction
uses (given its values in the bench VRF and the model): a vsmul.vx whose elements and scalar are
all -2^(SEW-1), at SEW 8, 16, 32 and 64 in turn, so that vxsat is set whatever the seed, and an
FP32 vfdiv.vf that raises OF, UF, DZ, NV and NX in turn (largest finite / 0.5, smallest normal /
2^24, 1 / 0, 0 / 0, 1 / 3), so that the check "every fflags bit raised" does not depend on the
seed either; the run fails when fewer instructions set vxsat than were forced, or when no
ARITH1 response was checked.

Permute and reduction unit (``dv/tests/perm``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Stimulus rule added to the bench (``perm_test``, ``perm_gen``): in the random mode the first
PERM instructions sweep every (operation, LMUL) pair, in a random order, before the free draw,
so that the coverage check "every operation at every LMUL with a legal SEW" does not depend on
the seed; a pair that no SEW or register choice makes legal is given up after 500 candidates
(the FP operations at LMUL 1/8 and 1/4).

Fault planting (VRF, writeback, VALU, sequencer)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each checker above was shown to fail on a planted one-line fault, applied to a copy of the design
file (never to ``rtl/``) and run on Edge-DSP (the four ``WB mbist`` rows: Sensor-Hub, behind a
run-time guard in one copy). All 24 were caught by the bench's own checks.

=================== ========================================================== ============
unit / test         fault                                                      first report
=================== ========================================================== ============
VRF conflict_all    arbiter age reversed (youngest first)                      o_rgnt
VRF conflict_all    one requester's bank conflict not counted                  conflict cnt
VRF ecc_s1          ECC event prefers single over double errors                o_ecc_evt
VRF ecc_s1          syndrome bit 7 inverted in the event                       o_ecc_evt
VRF random_s1       v0 copy of lane 1 takes a flipped bit                      o_v0
VRF random_s1       init stops one row early                                   o_init_done
VRF random_s1       injection only in lane 0                                   o_einj_done
VRF mbist           MBIST rows at or above BANK_ROWS accessed                  read data
WB random_s1        merge writes 8'hFE for be_one                              codeword
WB random_s1        channel allocation youngest first                          o_wprog
WB random_s1        encoder input bit 15 inverted                              codeword
WB random_s1        fflags overwritten instead of ORed                         o_cpl
WB random_s1        partial flag dropped at allocation                         o_cpl
WB mbist            ARITH2 body's MBIST enable never set (pip_wb)              mbist_rdata
WB mbist            slice index one address bit low (pip_ram_1r1w)             mbist_rdata
WB mbist            MBIST write data not repeated (pip_ram_1r1w)               mbist_rdata
WB mbist            scan enable does not block an MBIST write (pip_ram_1r1w)   mbist_rdata
VALU all_ops_s1     rne rounding without the LSB term                          data
VALU all_ops_s1     vxsat not restricted to eact                               vxsat
VALU all_ops_s1     signed clip with the wrong sign fill                       data
SEQ random_s1       hazard check ignored (i_hz_ok)                             merged word
SEQ random_s1       old destination never read for the last word               merged word
SEQ random_s1       inactive elements set to ones under vma = 0                merged word
SEQ throughput      instruction queue of one entry (bubble per instruction)    micro-ops
=================== ========================================================== ============

Decoder (``dv/tests/dec``)
~~~~~~~~~~~~~~~~~~~~~~~~~~

Bench ``tb_dec``: one ``pip_dec`` driven through ``dec_if`` by ``dec_test``; ``dec_gen`` makes the
stimulus, ``dec_check`` keeps a two-stage pipeline model and compares every output record with
the reference model's decode and operand-shape function over DPI (:doc:`units/model`), with
the model's built-class set equal to the one :doc:`units/dec` lists for this release.

Checks. Every cycle: ``o_valid`` equals the pipeline model (an input of cycle t leaves in
cycle t+2, one per cycle; a kill of cycle t or t+1 naming its tag or an older one removes it;
reset clears both stages), ``o_tag``, and for every record ``legal``; the whole record, field
by field (unit, op, vm, vd, vs1, vs2, src1, the read/write and mask flags, v0_rd, eew and emul
of each operand, nonseq, evl, vxsat_wr, fp, xres, mem_*), when the model calls the instruction
RVV-legal (built or not) and when the instruction is not recognized (the documented record:
raw fields, ``v0_rd = !vm``, everything else 0); no X in a compared record. Concurrent
assertions: ``o_valid`` never X after reset, a record only two cycles after an input with its
tag.

Stimulus. Register fields follow ten rotating patterns (disjoint aligned groups, aligned to
LMUL, odd registers, vd = vs2 / vs1, source in the upper half of a widened destination,
one-register shifts, v0, groups past v31, vs1 = vd or vs2, random); vl is drawn from 0, VLMAX,
VLMAX + 1 and random values, vstart from 0, below vl, vl, VLMAX - 1, VLMAX and random values
(frm 0..4: the host never passes DYN).

=========== ==========================================================================
test        stimulus
=========== ==========================================================================
opv         every OP-V funct3 (OPIVV .. OPMVX and OPCFG) x funct6 x vm, and every vs1
            sub-code of the eight unary groups x vm, each crossed with all 128 vtypes
            (vsew 0..7 x vlmul 0..7 x vill); then every encoding again with each of the
            22 vtypes that have a VLMAX, disjoint aligned registers and vl <= VLMAX
mem         LOAD-FP/STORE-FP x vector width x mop x lumop/sumop (unit, whole, mask, fof,
            one reserved) x nf x vm, crossed with all 128 vtypes; every width (scalar
            widths included) x mop x all 32 lumop/sumop values x nf x mew x vm once;
            then with legal registers and every vtype that has a VLMAX
random      300,000 random words (45 % OP-V, 35 % vector memory) and snapshots
kill        200,000 random words with 30 % idle cycles, kills on 12 % of the cycles (tags
            rewound as the IB does), two resets under traffic
=========== ==========================================================================

The random streams (``random``, ``kill``) hold one unit-stride segment load or store of a shape
that RVV 1.0 allows (nf 2 .. 8, EMUL x NF <= 8, aligned groups inside v0..v31, vl <= VLMAX) in
every 64 records while segment accesses are not built, whatever the seed; they must decode as
illegal. A sweep fails as "stimulus too thin" when it compared no legal record; ``opv`` also when
it saw no RVV-legal record of an unbuilt class while one of the four OP-V classes is not built,
``random`` and ``kill`` likewise while a class that the model's RVV decode can call legal (every
class but segment accesses, which the model calls illegal in this release) is not built, and
``kill`` when it killed nothing or did not reset twice.

Results (both configurations, seeds of ``tests.list``): 275,456 (opv), 173,312 (mem), 300,000
(random) and about 160,000 (kill, plus about 54,000 killed) records compared, no mismatch. At
Edge-DSP 17,336 (opv), 2,513 (mem) and 8,179 (random) records were legal and 11,710, 1,727 and
14,772 RVV-legal but of a class not built.

Planted faults (one line each, in a copy of the design under ``build/``, never in ``rtl/``):

=============================================== ==============================================
fault                                           result
=============================================== ==============================================
ARITH1 added to ``CLS_BUILT``                   caught (opv): legal record for an ARITH1
                                                encoding
overlap rule: widening source not required to   caught (opv): legal record for an illegal
be the upper part of the destination            overlap
kill age off by one (the kill tag survives)     caught (kill): ``o_valid`` in a killed slot
``eew_vd`` reported for mask destinations       caught (opv): ``eew_vd`` mismatch
``emul_vd`` reported for mask destinations      not caught: equivalent (the decoder's EMUL of a
                                                mask operand is already 0)
=============================================== ==============================================

Not covered: the fields of segment accesses (the model calls them RVV-illegal, so only
``legal`` is compared), frm values 5 and 6.

Host interface and instruction buffer (``dv/tests/hif``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bench ``tb_hif``: one ``pip_hif`` with its decoder and LSU front end replaced by responders.
``hif_test`` runs the cycle loop; ``hif_host`` is the host; ``hif_lsu`` the LSU front end; the
scheduler (random ``i_iss_ready``, long stalls with ``+fill=1``, ``i_sb_empty`` from its own
executing count) and the VRF (``i_vrf_init_done`` a random number of cycles up to
``BANK_ROWS`` after each reset) are modelled in ``hif_test``. The decoder is ``pip_dec`` itself
(killed by ``o_kill_*``) or, with ``+dec=model``, a two-cycle pipeline of the reference model's
decode with every class built (memory instructions of every kind, fault-only-first trims),
which is never killed, so the IB must drop the records of killed entries itself.

Checks. ``hif_ref`` is a cycle model of the IB written from :doc:`units/hif` (entry state,
the seven pointers, bypasses of decoder records and memory resolutions, commit before flush,
flush rewinding, issue register, quiesce and memory idle); every cycle it is compared with
every output: ``o_disp_ready`` (full boundary, initialization, quiesce), ``o_disp_tag``,
``o_dec_*``, ``o_resol_*``, ``o_mfe_*``, ``o_commit_*``, ``o_kill_*``, ``o_iss_*`` (effective vl
and partial), ``o_ib_wait``, ``o_quiesce_ack``, ``o_mem_idle``. ``hif_host`` checks the host
contract of :doc:`host-interface` independently of the cycle model: exactly one resolution
per live instruction, in program order; for non-memory and illegal memory instructions the
kind, cause, tval and elem that the reference model's legality gives; for legal memory
instructions the resolution the LSU responder sent; issue in program order of exactly the
committed instructions, with vl = evl (OK), k and partial (TRAP) or the trimmed vl (TRIM).
Concurrent assertions: ``o_mfe_*`` held until taken unless flushed, ``o_iss_*`` held until
taken, ``o_disp_tag`` stable while dispatch is not ready, the model decoder's two-cycle
latency; the unit's own assertions on illegal host uses stay armed (the host never commits
or flushes outside the rules).

Stimulus. The host dispatches legal instructions of the scheduler bench's generator and 12 %
random OP-V words; commits the oldest resolved instruction after a random delay; flushes
illegal instructions, flushes or commits as partial memory traps, flushes every younger
instruction after a committed trap or trim; random flushes of the oldest uncommitted
instruction (everything), the youngest, one in between, or ``o_disp_tag`` with a dispatch in
the same cycle, also in the cycle of a commit. The LSU responder accepts with random ready,
resolves in random order (OK, TRAP at k in [vstart, evl), TRIM for fault-only-first loads) and
sends a resolution of a killed entry in the kill-broadcast cycle, which the IB must drop.

================ ==========================================================================
test             stimulus
================ ==========================================================================
rtl_s1           6,000 instructions, ``pip_dec`` as decoder
model_s2         model decoder (every class built)
fill_quiesce_s3  long scheduler stalls (IB full for thousands of cycles), quiesce requests
reset_s4         two resets under traffic, model decoder
flush_s5         flushes on 12 % of the cycles
model_fill_s6    model decoder, IB full, quiesce, flushes on 6 % of the cycles
================ ==========================================================================

Results (both configurations): all pass. Edge-DSP rtl_s1: 6,000 dispatched, 3,602
resolutions, 2,500 commits and issues, 115 partial; 806 flushes (72 of the oldest uncommitted
instruction, 64 of the youngest, 60 in between, 91 of ``o_disp_tag``, 519 of a trap or of the
instructions younger than a committed trap, 182 in the cycle of a commit); 985 memory
resolutions, and 48 resolutions of killed entries sent in the kill-broadcast cycle and
dropped. fill_quiesce_s3: 8,755 cycles full, 13,804 cycles with dispatch held by quiesce,
5,809 quiesce-acknowledge cycles. model_s2 and reset_s4: 8 and 9 trims.

Planted faults:

=============================================== ==============================================
fault                                           result
=============================================== ==============================================
``o_disp_ready`` ignores ``i_quiesce_req``      caught (fill_quiesce_s3): ready during a
                                                quiesce request
``o_disp_ready`` low one entry early            caught (Sensor-Hub fill_quiesce_s3)
illegal-instruction resolution with elem 0      caught (rtl_s1) by the host contract check
instead of vstart
TRIM issued as partial                          caught (Sensor-Hub model_s2): ``o_iss_partial``
                                                mismatch
``o_mfe_*`` not cleared by a flush              caught (flush_s5): ``o_mfe_valid`` after the
                                                flush
=============================================== ==============================================

Not covered: dispatch of scalar-width LOAD-FP/STORE-FP words (the memory-idle flag of such an
entry); resolutions of killed entries later than the kill-broadcast cycle.

Scheduler (``dv/tests/sched``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bench ``tb_sched``: two ``pip_sched`` instances on the same inputs, one with every hazard port
a same-cycle port (``HZ_AHEAD = 0``) and one with the parameter's default, the look-ahead ports
that ``pip_top`` uses (it sets no ``HZ_AHEAD``; the bench prints the value it ran with and fails
when it has no look-ahead port). ``sched_test`` plays the IB (offers held until taken,
``i_ib_wait``), the five units (random ``i_unit_ready``; one micro-op engine per hazard port,
stepping ``sched_inst`` plans, whose hazard stage presents in cycle c on ``i_hz_nxt`` the
request it holds on ``i_hz_req`` in c+1, as :doc:`units/sched`, "Same-cycle and look-ahead
ports", defines: the next micro-op when the current one is let through in c or the stage is
empty, else the current one; a unit takes an instruction in its handshake cycle, so look-ahead
requests also come in the cycle the entry is loaded), the VRF read grants (one per requester
and cycle, random delay, oldest first), the writeback (up to four write progress events per
cycle, one per entry, random pipeline latency, completion tokens, random channels) and
retirement (in order, random delay, sometimes in the cycle of the last write). ``sched_gen``
makes random RVV-legal instructions decoded by the reference model with every class built, so
ranges, roles, EEW/EMUL, widening and narrowing, mask layouts, out-of-order sources, v0 use,
vl = 0 and vstart >= vl come as the decoder gives them; memory instructions are issued as
partial (vl trimmed to k) in 15 % of the cases; with ``+seg`` that share of the unit-stride,
fault-only-first, strided and indexed accesses are segment accesses (nf 1 to 7), and the
register pool also draws the field-group registers of the last one.

Checks. ``sched_ref`` is a reference hazard model written from :doc:`units/sched`: word
ranges from the decoded fields, progress pointers, age, the RAW, WAR, WAW and v0 rules, and the
field-group ranges of segment accesses (the NF field groups accessed in (EG, field) order; a
word is pending until that word was reported, in the form of the specification's note for a
reference model, not its order keys). Every cycle and port, ``o_hz_ok`` of both instances must
equal the reference answer (a look-ahead port's answer in c+1 to its request of c comes from the
state of the end of c, which is the state the reference answers ``i_hz_req`` of c+1 from): a
request let through while the reference names a blocker is a violation, a request refused
without any blocker is independent work held (both are errors, and both counts are printed:
they must be zero), and no answer may change with its cycle's ``i_hz_nxt``. At every read
grant and VRF write the rules are checked again at the event itself. Also every cycle, for both
instances: ``o_iss_ready`` (scoreboard full, two-entry issue buffer), one-hot ``o_unit_valid``
and the ``o_iss`` payload (sb_id in allocation order, vl, vta forced undisturbed when partial),
``o_alloc`` (one cycle after each IB handshake), ``o_sb_head``, ``o_sb_empty``, and ``o_stall``
one cycle later (issue-side cause by priority, raw_wait and war_waw_wait from the reference
blockers); at the end every instruction retired. Concurrent assertions: IB offers held until
taken, ``o_unit_valid`` one-hot or zero and held with a stable payload until accepted,
``o_alloc`` exactly one cycle after an IB handshake, refused hazard requests held unchanged,
each request equal to the previous cycle's look-ahead request, retirement names the head.
Index query (:doc:`units/sched`, "Index query"): in ``+ixq`` percent of the cycles (default 50)
the bench asks ``i_ixq_valid``/``i_ixq_word`` of both instances, half of the time for a word of
a live entry's write range (sometimes the word written in that cycle), else any word; in the
next cycle ``o_ixq_wait`` of both must equal ``sched_ref`` on the state of the end of the
query's cycle: high when a live, loaded entry with a write range still has the word pending in
it (its progress of that cycle applied, a ``last`` or a retirement of that cycle clearing it),
or when an entry with a write range was loaded in that cycle; low after reset and after a cycle
without a query. A test fails as too thin when it made no look-ahead request in its entry's
loading cycle, none whose answer depended on the events of its own cycle, or (with ``+seg``) no
chained read, no write let through and no refusal on a field group f > 0 of a live segment
access; or, with queries, when no query was answered wait, every query was, none waited only
for an entry loaded in its cycle, or none was free on a word written in its cycle.

================ ==========================================================================
test             stimulus
================ ==========================================================================
dense_s1/s2      20,000 instructions on a pool of few aligned registers (dense hazards),
                 unit, grant and write rates changing every 500 cycles
wide_s3          all 32 registers (mostly independent work)
full_rate_s4     units, grants and writes always ready (back-to-back issue, scoreboard full)
reset_s5         10,000 instructions, one reset under traffic
nosb_s6/s7       read progress flagged as naming no entry (the LSU's index reads), ignored
seg_s8           ``+seg=50``: segment accesses among dense hazards
seg_full_s9      the same at full rate
================ ==========================================================================

Results (``python3 dv/run_tests.py --build-dir build --config sensor_hub --config edge_dsp
--bench sched -j 3``, on the scheduler RTL with per-field-group chaining and the look-ahead PERM
port): all nine tests pass at both configurations; the look-ahead instance ran with ARITH0,
ARITH1, ARITH2 and PERM as look-ahead ports (``001111``). Before that RTL (field groups f > 0
of a segment access pending until it was done, PERM a same-cycle port) dense_s1 to nosb_full_s7
passed and seg_s8 and seg_full_s9 failed at both configurations on requests held without a
hazard (Edge-DSP seg_s8: 10,362, none let through past a blocker), as the specification then
ahead of the RTL gave it. Sensor-Hub seg_s8: 20,000 instructions issued and retired (6,347
ARITH0, 2,244 ARITH1, 1,206 ARITH2, 1,121 PERM, 9,082 LSU; 1,323 partial, 2,315 with an empty
body), 44,655 micro-ops, 78,539 refusals with a RAW or v0-read blocker and 79,121 with a WAR,
WAW or v0-write blocker, 0 violations, 0 requests held without a hazard, 23,149 cycles with
the scoreboard full; 176,824 look-ahead requests, 3,917 of them in their entry's loading cycle
and 14,680 whose answer differed from the one of the state their cycle began with; 2,824
segment accesses, on whose field groups f > 0 778 reads were let through as chained, 1,001
writes after their word was passed, and 17,978 requests refused. Edge-DSP seg_s8: 72,834 micro-ops, 0 violations, 0 held, 2,859
segment accesses (665 chained reads, 883 writes let through and 20,298 refusals on field groups
f > 0).

Index query (``python3 dv/run_tests.py --build-dir build --config sensor_hub --config edge_dsp
--bench sched --test '*/sched/*' -j 2``, on the tree with ``pip_sched_ixq``): all nine tests pass
at both configurations. Sensor-Hub dense_s1: 38,124 queries, 22,853 answered wait, 2,995 of them
only for an entry loaded in their cycle, 2,316 free on a word written in their cycle; Edge-DSP
dense_s1: 50,217, 27,598, 3,111 and 3,638. Planted fault in a scratch copy (not committed): the
index query's pointer compare ``>=`` made ``>`` (a word equal to the write pointer, the next one
to be written, reported written), with the module's own ``a_answer`` assertion removed so that
the bench's check alone judges: Sensor-Hub dense_s1 and full_rate_s4 fail ("o_ixq_wait 0,
expected 1 (query of word 8: pending)", 23,340 and 21,960 mismatches); with the assertion kept,
``a_answer`` fails first.

Planted faults:

=============================================== ==============================================
fault                                           result
=============================================== ==============================================
pending-word compare ``>=`` made ``>`` (a word  caught (dense_s1): micro-op let through
equal to the pointer passes)                    past a RAW blocker
age row replaced by "every other entry"         caught (wide_s3): micro-op held without a
                                                hazard
v0-write rule removed                           caught (Sensor-Hub dense_s2): micro-op let
                                                through past a v0 reader
``o_iss_ready`` ignores a full scoreboard       caught (Sensor-Hub full_rate_s4): ready with
                                                eight entries allocated
stall priority: ``not_committed`` reported as   caught (dense_s1): ``o_stall`` mismatch
``ib_empty``
look-ahead port: a word equal to the one        caught (Sensor-Hub dense_s1): look-ahead
written in the cycle still pending (``>=`` for  instance holds micro-ops without a hazard
``>`` in the advance compare)                   (1,904)
look-ahead port: read ranges' live flags from   caught (Sensor-Hub dense_s1, full_rate_s4):
the registered state (a completion in the       held without a hazard (733, 744)
cycle ignored)
look-ahead port: the answer not registered (the caught (Sensor-Hub dense_s1): answers change
answer to ``i_hz_nxt`` on ``o_hz_ok``)          with ``i_hz_nxt``, 4,708 let through
look-ahead port: the requester's reads-v0 flag  caught (Sensor-Hub dense_s1): micro-op let
from the registered state (an entry loaded in   through past a v0 writer (34), v0 read at the
the cycle ignored)                              VRF behind a writer
bench: a request not presented a cycle ahead    caught (Sensor-Hub dense_s1): ``a_hz_ahead``
(5 % of the stage's empty cycles)
=============================================== ==============================================

The look-ahead faults were planted in ``pip_sched_hz`` of a copy of the tree under ``/tmp``
(before the field-group RTL) behind a run-time selector and run with
``+verilator+error+limit+1000000``, so that the unit's own assertion ``a_ahead_answer`` (which
fires on the first three) does not end the run before the bench reports; the bench fault in
``sched_test`` of the same copy. Two faults in ``pip_sched_sb`` of a second copy, with the
field-group RTL, run the same way on Sensor-Hub seg_s8 (which passes there with no fault
selected):

=============================================== ==============================================
fault                                           result
=============================================== ==============================================
a segment access's write pointer loaded with    caught: micro-op let through past a RAW
its first word, not that word's key             blocker in both instances (278 violations),
                                                a read at the VRF before the older write
store data (``ROLE_VS3``) read progress taken   caught: requests held without a hazard (66)
as the word, not its key                        and let through (64)
=============================================== ==============================================

Vector LSU (``dv/tests/lsu``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bench ``tb_lsu``: ``pip_lsu`` alone, written from :doc:`units/lsu` (its ports, timing and rules)
and the contracts it names (:doc:`host-interface`, translation port and ordering handshake;
:doc:`integration`, AXI4 attributes; :doc:`units/sched`, hazard checks and issue;
:doc:`units/wb`, result queues and credits). A real ``pip_dec`` produces the decoded records of
the IB feed. The AXI4 slave agent (memory, latency, ID reordering, beat interleaving, ready
backpressure, SLVERR/DECERR ranges), its protocol monitor, the translation agent and page table,
the host program generator (``host_rand_seq``) and ``env_cfg`` are the top-level environment's,
reused unchanged. The classes of the folder stand in for the rest of the VPU:

=================== ==========================================================================
class               role
=================== ==========================================================================
``lsu_host``        host and IB: program-order dispatch with non-memory fillers, ``i_dmem``,
                    ``i_disp_tag``, decoder feed, ``i_mfe`` offers held until taken or killed,
                    resolution checks, commit, trap handling (partial commit, flush of younger
                    entries, fault repair and restart at vstart = k; misaligned dropped), random
                    flushes of speculative entries and of a dispatch in the flush cycle
``lsu_sched``       scheduler: in-order allocation of ``SB_DEPTH`` entries, ``i_iss`` held until
                    ``o_iss_ready`` (vl = k and vta = 0 when partial), filler execution,
                    in-order retirement, ``i_sb_empty``, ``i_sb_head``, ``i_ib_wait``
``lsu_hz``          scoreboard hazard ports: RAW, WAW, WAR and the v0 rules against older live
                    instructions, plus random hold-offs; answered in the request cycle. The
                    index query as :doc:`units/sched`, "Index query", gives it, from
                    ``lsu_sched``'s entries: ``i_ixq_wait`` in c+1 is high when an entry that
                    is not done and has a write range (a load with a body, from the group's
                    first word) still has the word of c pending at the end of c (every word
                    of the range before the LSU issue; then the body words whose tokens are
                    not yet applied, and the words below the first body word until the first
                    token), or when such an entry is loaded in c (the cycle after its IB
                    handshake)
``lsu_vrf``         VRF read ports: random grants, data ``VRF_RD_LAT`` cycles after the grant
                    (random data otherwise), the v0 flop copy; an index read's ``sb_id`` is
                    ``i_sb_head`` of the cycle its request was loaded (the cycle before it is
                    first shown) and stays while it is held
``lsu_wb``          LSU result queue: pops at random from the cycle after the push, credits
                    returned after a random delay, merge into the bench's register file
``lsu_ord``         scalar accesses through the ordering handshake (some withdrawn)
``lsu_axi``         AXI traffic against the instructions
``lsu_err``         bus-error events
``lsu_env``         set-up of memory, page map, device pages, faults and error ranges in the
                    agents and the reference model; the cycle loop; reset under traffic
=================== ==========================================================================

Timing of the IB broadcasts follows ``pip_hif`` (:doc:`units/hif`): a host commit or flush in
cycle t is shown on ``i_commit_*`` / ``i_kill_*`` in t+1; a dispatch of the flush cycle is
discarded by the IB and killed by that broadcast; ``i_dmem_*`` is shown in the dispatch cycle, so
a dispatch in t+1 (which reuses the flushed tag) is not killed. This is also what ``pip_lsu``
implements; the "Tags" section of :doc:`units/lsu` still says that ``i_kill_*`` comes in the
flush cycle itself and must be updated.

Checks. Expected values come from the reference model (register contents, memory image, traps)
and from the rules of the specification (bursts, byte enables, ordering), never from the RTL:

- resolutions in program order; kind, cause, tval and element k equal to the model's (checked
  when the entry is the oldest uncommitted one, so the model state is final; OK resolutions
  carry zero fields); none for an entry after its kill cycle;
- every load token: words of the body ``[vstart, vl)`` in order, each after its hazard check
  passed; ``lane_we``, ``be_new`` and ``be_one`` as the architecture's write policy gives for
  mask, vstart, vl, vma, vta, mask accesses and partial instructions; data equal to the model on
  every new byte; the old-destination bytes it keeps equal to the register file; a completion
  token only as the last; after its last token the whole register file equals the model's;
- stores: exactly one completion token, in store order, after all their write responses; loads
  finish in load order; no flags, vxsat or scalar result on any token; never more than
  ``RESQ_DEPTH`` tokens without a credit;
- hazard and VRF ports: port 0 carries load EG writes, port 1 store data reads (role vs3) inside
  the instruction's body range; store data reads in body order after their hazard check;
  old-destination reads after the word's hazard check; requests held until granted; the index
  port stays idle;
- AXI (besides the agent's protocol checks: stable AR/AW/W payloads, INCR bursts of at most 16
  beats inside 4 KiB, AxCACHE from the page attributes, AxPROT, RREADY and BREADY always high,
  WSTRB inside the beat, WLAST on the last beat, ARID not reused while outstanding): every AR is
  the next burst of the oldest load with bursts left (16-beat aligned blocks over the fetched
  span, pages that are not ok skipped); a killed load gets only ARs that were valid by its kill
  cycle; device pages only after commit; every AW is the next burst of the oldest issued store;
  no AR while an older live store with an overlapping byte range lacks write responses, no AW
  while an older live load with an overlapping range lacks read data; writes to one page share
  an AWID; at most ``RT_ENTRIES`` reads, ``WR_BURSTS`` writes and ``RDB_BEATS`` read beats of
  live loads outstanding; the translation agent checks ``XLATE_OUTSTANDING``; a transfer of an
  element (strided or indexed) load is attributed to the oldest such load it carries a new
  element for, and only to a load whose element size or whole beat its AxSIZE is: an element
  load reads every element of ``[vstart, evl)`` on an ok idempotent page ahead, also past a
  trap element after its commit (the LSU specification, "Run-ahead reads"), and such a read may
  cover a byte of a younger element load of another EEW (``edge_dsp/lsu/sbackpres`` and
  ``smisal`` failed on that attribution; the RTL's reads were in program order; with the
  ARSIZE of element reads one above EEW, planted in a scratch copy (fault 16 of "Planted faults
  (top level)"), both fail at Edge-DSP: "AR ... len 0 size 4 belongs to no load" and "AR ... len
  0 size 1; the next read of [13 tag 6 vle64 ...] is ..."); a strided or indexed segment load's
  reads follow its load access walk: each must be the burst of the next piece of the walk in
  element order (every ok piece of an idempotent page, active or not and also past the trap
  segment; an ok device piece after commit and, masked, v0 final, if active and below the
  resolved vl), and a younger load's read while an older segment load has a piece left, waits
  at a device piece or has not read its indices is an error (``edge_dsp/lsu/esegs``,
  ``esegmis``, ``esegfault`` and ``esegflush`` failed on the earlier attribution by new
  elements carried, which gave an older segment load's read of an inactive segment or of one
  past its trap segment to a younger load; the RTL's reads were in program order);
- bus errors: one event per instruction at most, for a committed instruction (PC), with the
  address and response of one of its errored beats or write bursts; a model-reported bus error
  must be reported within the LSU specification's bound ("Errors"): a store's within 4 cycles
  of the later of its last token and its last write response, a load's before its last token
  (the load's completion waits for its check; an event after the load's last token is an
  error), with the model's first errored beat (element loads: element) for every load, masked
  or not; none for an instruction the model calls clean (an errored beat or element read that
  carries only inactive elements reports nothing);
- ordering handshake: ``o_ord_ready`` only while no memory instruction at or older than T lacks
  write responses (scalar loads) or write responses or read data (scalar stores), and at most two
  cycles after that starts to hold;
- end of test: the LSU idle, nothing outstanding, the whole memory image equal to the model's.

Tests (``tests.list``, both configurations, fixed seeds; ``lsu_test`` lists the knobs):

=========== ===============================================================================
test        stimulus
=========== ===============================================================================
unit        random vle/vse 8..64, vlm/vsm, whole-register loads and stores, masked and
            unmasked, random vl, vstart and policies, page crossings; AXI latency 40..200
            with ID reordering
policies    mostly masked, vstart in 40 % of the accesses, frequent vtype changes
backpres    AR/AW/W ready 35..40 %, MMU ready 50 %, beat interleaving, heavy hold-offs on
            the hazard, VRF, issue, IB and writeback responders
buserr      14 SLVERR/DECERR ranges on whole beats
xfault      page and access faults on random pages (a new one after each repair), slow
            MMU; precise traps at element k and partial execution of [vstart, k)
misalign    25 % misaligned base addresses
flush       random flushes of speculative entries (2.5 % of cycles) with commits held up to
            70 cycles, so run-ahead reads are in flight when their load is killed
order       two data pages: overlapping loads and stores (load after store and back)
device      device (not idempotent) and non-cacheable pages
remap       random virtual-to-physical page permutation
ordhs       scalar loads and stores through the ordering handshake, some withdrawn
reset       reset asserted twice under traffic, a new program after each
mixed       everything at once (seed 23)
mixed_b     the same, seed 24
partial     directed traps (``lsu_partial_test``): vlm.v, vle8.v, vse8.v, vsm.v and vle32.v
            starting a few bytes before a faulting page, vstart 0 or 1, so k > vstart is not
            the first element of an EG; partial commit, repair, restart at vstart = k
perf        throughput (``lsu_perf_test``): back-to-back vle32.v, LMUL = 8, fixed 40-cycle
            memory, every responder at full rate
perf200     the same against a fixed 200-cycle memory, the requirements' longest latency: R
            busy at least 85 % at Edge-DSP (the read data buffer covers the round trip), at
            Sensor-Hub ``RT_ENTRIES`` (8) read bursts in flight at once (AR handshake to last
            beat, at the LSU's AXI port)
=========== ===============================================================================

Throughput (``perf`` and ``perf200``, measured with ``python3 dv/run_tests.py --bench lsu
--test '*/lsu/perf*'`` at both configurations): R busy from the first to the last read beat and
the read bursts in flight (AR handshake to last beat, at most and on average over that window),
48 back-to-back vle32.v at LMUL = 8 against a fixed 40-cycle (``perf``) or 200-cycle
(``perf200``) memory.

=========== ======= ===================================== ===================================
config      latency R busy                                read bursts in flight (most, mean)
=========== ======= ===================================== ===================================
Edge-DSP    40      100.0 % (768 beats in 768 cycles)     16, 12.95
Edge-DSP    200     100.0 % (768 beats in 768 cycles)     16, 12.95
Sensor-Hub  40      100.0 % (384 beats in 384 cycles)     8, 6.06
Sensor-Hub  200     33.0 % (384 beats in 1,164 cycles)    8, 7.36
=========== ======= ===================================== ===================================

Targets: R busy at least 85 % at Edge-DSP; 8 read bursts in flight at once at Sensor-Hub (its
R rate at 200 cycles is bound by 8 bursts of 8 beats per round trip). On the read data buffers
of the architecture's table (64 and 16 beats, run on that RTL with these tests) they gave:
Edge-DSP 100.0 % at 40 cycles, 31.1 % at 200 (768 beats in 2,473 cycles), 4 bursts in flight
at most (``perf200`` failed); Sensor-Hub 32.3 % and 7.9 %, 2 bursts at most (both failed).

Fault planting. Each checker was shown to catch a fault once: 22 one-line faults were planted
in a copy of ``rtl/lsu`` (never in ``rtl/``), each enabled by its own plusarg so that one build
per configuration serves all of them, and each was run with the test named below, with the
RTL's own assertions off (``+verilator+noassert``) so that the bench alone has to find it.

==== ============ ========================================== ========== ========================
id   file         fault                                      test       caught by
==== ============ ========================================== ========== ========================
1    pip_lsu_lda  one bit of every read beat inverted        unit       load data vs model
2    pip_lsu_ld   inactive body bytes: vma taken inverted    policies   be_new / be_one
3    pip_lsu_ld   every lane enabled on write tokens         policies   lane_we
4    pip_lsu_res  a credit returned with every load token    backpres   result credits
5    pip_lsu_st   store data read without the hazard ok      order      read before hazard ok
6    pip_lsu_fe   trap tval off by one                       xfault     resolution vs model
7    pip_lsu_ar   device pages read before commit            device     device AR after commit
8    pip_lsu_ar   ordering-matrix wait of loads ignored      order      AR vs older store's B
9    pip_lsu_wr   ordering-matrix wait of stores ignored     order      AW vs older load's data
10   pip_lsu_wr   AWID from a counter, not the page          order      same-page AWID
11   pip_lsu_ord  pending stores ignored by the handshake    ordhs      handshake safety
12   pip_lsu_rt   beats of killed loads written              flush      read beats of live loads
13   pip_lsu_lda  read bus error always reported as SLVERR   mixed      bus-error event
14   pip_lsu_st   WSTRB ignores the mask                     policies   memory (later load data)
15   pip_lsu_liq  memory done without responses              unit       store completion after B
16   pip_lsu_rt   RREADY low                                 unit       axi_monitor
17   pip_lsu_fe   16-bit misalignment not detected           misalign   resolution vs model
18   pip_lsu_ord  ready never given                          ordhs      handshake liveness
19   pip_lsu_ar   bursts split at 8-beat blocks              unit       AR burst list
20   pip_lsu_ld   old-destination data inverted              policies   kept old bytes
21   pip_lsu_st   store data request dropped without a grant unit       request held until grant
22   pip_lsu_fe   load page fault reported as access fault   xfault     trap cause vs model
==== ============ ========================================== ========== ========================

Edge-DSP: 22 of 22 caught. Sensor-Hub: 20 of 22; faults 13 and 22 are not excited by those
seeds there (no DECERR read error, no load page fault), and they are caught at Edge-DSP. With the
RTL's assertions on, faults 4, 5 and 12 are caught first by the LSU's own assertions (credit
counter overflow, hazard request stability, read data buffer slot checks).

Results (``python3 dv/run_tests.py --bench lsu``, both configurations): 74 passed, 0 failed.
Per test, the run reports what it exercised; for example at Edge-DSP ``flush`` kills 1014
entries, 167 of them loads with reads in flight; ``xfault`` takes 10 traps, ``partial`` 7 (all at
k > vstart); ``buserr`` sees 17 errored read beats and 8 errored write bursts (14 events);
``ordhs`` makes 39 scalar accesses that wait 4248 cycles in all; ``reset`` resets with 24
instructions and 5 AXI transactions in flight. While the LSU was being finished, the bench found,
and the unit's designer has since fixed: two bus-error events for one store with two errored
bursts; the tail of a partial ``vlm.v`` written as ones (the "Load back end" text of
:doc:`units/lsu` still gives ``be_one`` = tail and (vta or mask access) without excluding partial
instructions); an entry accepted after a flush never translated (a hang); two assertions with
wrong expressions (4 KiB crossing, ``i_mfe`` stability under the kill timing above).

Strided and fault-only-first accesses (``lsu_elem_test``, ``lsu_stride_test``,
``lsu_fof_test``; the ``s*``, ``fof*``, ``strap0``, ``skill``, ``kback`` and ``kstale`` lines of
``tests.list``): the constrained-random scenarios above rerun with strided loads and stores
(strides 0, EEW, -EEW, small and large multiples, larger than a page in both directions, not a
multiple of EEW) and fault-only-first loads mixed into the unit-stride program, and each fails
when the stimulus it exists for did not occur; directed programs per EEW cover stride 0 (the
last element wins), misaligned elements (precise trap), faulting pages at element k (partial
execution, repair, restart), inactive faulting elements (no trap), device pages (element order
after commit), SLVERR/DECERR on element transfers, trims at k > 0 (vl = k, nothing at or past k
written), faults at element 0 (trap), a bus error in a fault-only-first load (no trim), and the
host's hold-or-flush rule after a trim. ``flush_b`` (seed 615) is the flush that once left a
killed load's data in the read data buffer (fixed in ``pip_lsu_ar``: the read walk overwrote
the oldest LSU queue entry's buffer start while the queue was full).

Segment accesses (``lsu_seg_test``; ``segilv``, ``segtrap``, ``segfof``): written from
:doc:`units/lsu` ("Segment accesses"), before the RTL. The bench models unit-stride and
fault-only-first segments (``lsu_ent``): the span of NF x EEW bytes per segment, its bursts,
and the EG micro-ops in (j, f) order (word ``(vd + f x max(1, EMUL)) x EGS_PER_REG + j``) with
the one-field byte enables of EG j, for load tokens, store data reads and the hazard requests.
``segilv``: per EEW and NF 2 .. 8 a vsseg of random registers and the vlseg of the same bytes
back (interleave, then deinterleave), a vlseg of random memory from the middle of a beat,
LMUL 2, 4 and 1/2, masked with both mask policies, vstart > 0, short vl with both tail
policies, vl = 0. ``segtrap``: a load and a store per EEW and NF 2, 3, 5, 8 with field 0, 1 or
NF - 1 of segment k = 1 .. 5 at the start of a faulting page (a straddling segment for f > 0):
partial execution with segments [vstart, k) written in all fields, repair, restart at k; the
same with vstart = k; a misaligned base. ``segfof``: vlseg..ff trimmed to k whole segments
(segment k starting or straddling a persistent faulting page, vstart = k, a masked-off segment
k), and trapping at segment 0. Each fails when its planned traps and trims did not happen.
Strided and indexed segments are modelled as element accesses of whole segments (next
paragraphs).
Planted fault (a copy of the tree with the segment class built and no segment datapath),
Sensor-Hub: all three fail (``segilv``: an AW of the first ``vsseg2e8.v`` that is not its next
expected burst; ``segtrap`` and ``segfof``: resolutions against the model). Every base of
``segilv`` is a multiple of its EEW (a misaligned base traps, RISC-V "V" Vector Extension 1.0,
section 7.8).

Strided and indexed segment accesses (``lsu_eseg_test``, ``lsu_esegdir_test``, ``lsu_eseg_seq``,
``lsu_seg_axi``; the ``eseg*`` lines of ``tests.list``): written from :doc:`units/lsu`
("Segment accesses", "Strided and indexed segments") and rule 8 of :doc:`units/dec`, with the
reference model's results. ``lsu_ent`` keeps, for such an access, two *pieces* per segment in
its element lists (the bytes of segment i in each aligned 16-beat block it touches, each with
its page's translation; a misaligned segment is one piece that is not ok), so the element
rules of ``lsu_axi`` (attribution of every transfer, device pieces only after commit, below the
resolved vl and active, ordering against everything) apply to pieces; the EG micro-ops, byte
enables, hazard requests and store data reads are those of unit-stride segments, in (j, f)
order. ``lsu_seg_axi`` checks the transfer shape that the specification fixes: every read and
write is the INCR burst of one piece (AxADDR its first beat, AxLEN its beats - 1, AxSIZE
log2(DLEN/8)), so a segment inside one aligned beat is one single-beat transfer with all its
fields; every W beat strobes exactly the piece's bytes in that beat with their data from the
model's source registers; a segment store's AW is its next active piece in element order.
``lsu_err`` takes a segment load's bus-error address anywhere inside an errored piece it read,
and compares it with the model's first active errored field. ``lsu_eseg_seq`` (random programs)
steps the (NF, EEW) pair round robin over NF 2 .. 8 and EEW 8 .. 64 with a random LMUL that fits
(NF x LMUL <= 8) and draws strides of eight kinds (zero, dense NF x EEW, negative, not a power of
two, DLEN/8 plus a field, above a page, overlapping, not a multiple of EEW) and index patterns
from ``lsu_rand_seq`` (duplicates, page boundaries, permutations, top bit set, a misaligned
segment) in a window that keeps whole segments in the data region; with ``p_cross`` a field of
a random segment starts a page. ``lsu_eseg_test`` runs eleven scenarios of ``lsu_test``
(``esegs`` .. ``esegmix``: latency and reordering, policies, backpressure, SLVERR/DECERR,
translation faults at random segments, misalignment, flushes with reads in flight, ordering on
two pages, device pages, resets, all at once); ``esegs`` fails unless all 28 (NF, EEW) pairs
were generated. ``lsu_esegdir_test``: ``esegdir`` (per EEW and NF a store crossing beats and the
load of it back, dense and negative strides, stride 0 for loads and stores, segments crossing a
16-beat block and a page, masked with vma and vstart, device pieces, errored beats, indexed
segments with duplicate indices for loads and ordered and unordered stores) and ``esegtrapd``
(field f = 0, 1 or NF - 1 of segment k at a faulting page: partial execution of [vstart, k) in
all fields, tval of the first faulting field, repair and restart at k; vstart = k; indexed
traps; an inactive faulting segment; a misaligned base). Each test fails when its stimulus did
not occur, so all of them fail while the decoder's built set lacks ``CLS_SEG_STRIDED`` and
``CLS_SEG_INDEXED``.
Runs on this tree (``python3 dv/run_tests.py --build-dir build --config <config> --bench lsu``):
Sensor-Hub 57 passed, Edge-DSP 55 passed, the listed failures unchanged (``ssparse``, ``icoal``,
``ichain``; at Edge-DSP also ``sbackpres`` and ``smisal``), and the 13 ``eseg*`` tests fail at
both configurations because the classes are not built (random: "no strided or indexed segment
access generated", every candidate refused by the decoder; directed: "pip_dec calls ...
illegal"), so the piece model changed nothing for the other element accesses.

Against branch ``lsuseg`` (the LSU designer's strided and indexed segments, merged into a
scratch worktree, not committed; ``esegreset`` before its late-reset change), ``--test
'*/lsu/eseg*' --test '*/lsu/seg*'``. Sensor-Hub: ``segilv``, ``segtrap``, ``segfof``, ``esegs``
(502 piece reads, 253 piece writes, 344 W beats checked, 249 pieces of more than one beat, all
28 (NF, EEW) pairs), ``esegpol``, ``esegfault``, ``esegflush``, ``esegdev``, ``esegmix`` and
``esegtrapd`` pass; ``esegbp`` (a ``vlsseg5e16`` VRF word differs from the model in two bytes),
``esegerr`` (bytes of an errored beat of a ``vlsseg3e32`` written non-zero), ``esegmis`` (the
upper four bytes of ``vloxseg3ei64`` words differ from the model), ``esegorder`` (a re-dispatched
``vsuxseg2ei16`` completes before any write, then its fields go out as one-field narrow writes),
``esegdir`` (a masked ``vlsseg5e8`` reads before two older segment loads and while an older
``vssseg5e8`` has not written) and ``esegreset`` (the stimulus: no segment store before the
first reset) fail. Edge-DSP: the same pass except ``esegfault`` (an AR taken for a younger
``vle16``'s next read), ``esegorder`` and ``esegflush`` (reads after the kill of a segment load
"belong to no load"), ``esegdir`` (the same ordering failure) and ``esegreset``; ``esegbp``,
``esegerr`` and ``esegmis`` pass there. With ``esegreset``'s late resets, the whole bench on the
merge: Sensor-Hub 65 passed, 5 failed (``esegbp``, ``esegerr``, ``esegmis``, ``esegorder``,
``esegdir``), Edge-DSP 64 passed, 4 failed (``esegfault``, ``esegorder``, ``esegflush``,
``esegdir``), the listed failures of the other tests unchanged. The ``esegdir`` failure is an
ordering one: in the verbose log (``+verbose``) the masked ``vlsseg5e8`` issues its first AR at
time 7569 while the older ``vssseg5e8`` issues its first AW only at 7773. The others are not
analysed further; they are for the LSU's designer.
Planted faults in a copy of the merged RTL (one build, each behind a plusarg), ``esegs`` at
Sensor-Hub, with and without the RTL's assertions: a piece burst one beat too long when it ends
at a beat boundary (``pip_lsu_eag``): fails ("AW ... len 1 ...; its next piece 6 (segment 3) is
2 bytes at ...: burst ... len 0"); a segment piece's beat strobing one field more
(``pip_lsu_ste``): fails ("WSTRB 0700 ...: WSTRB 0300"). The same test passes without them.

Segment stores without an active segment (``lsu_esegzero_test``, ``esegzero``; written from
:doc:`units/lsu`, "Strided and indexed segments", "Store back end", and :doc:`host-interface`,
"Completion"): per EEW 8 .. 64 and NF 2, 3, 5 and 8 at LMUL 1, a masked strided segment store
of 1, 2 and VLMAX segments at stride NF x EEW and NF x EEW + DLEN/8 and a masked unordered and
ordered indexed segment store of 1 and 3 segments, v0 = 0, each followed at once by an unmasked
dense strided (stride EEW), sparse strided (3 x EEW) or indexed store; the IB offers, the
scheduler issues and the host commits without gaps, memory latency 2 .. 30 (160 pairs). A
segment of more than one beat is stepped piece by piece without a transfer; the element store
behind it must still send its completion token only after all its writes are acknowledged
(``lsu_wb``), its W beats must be its own elements' (``lsu_axi``), the LSU must become idle at
the end (else the watchdog fails the test), and the memory image must equal the model's. On the
RTL before the mend it fails at Sensor-Hub (a ``vsse64`` behind a ``vssseg8e64`` of two inactive
segments completes with its writes still to do, its W beats then come without their AW) and
passes at Edge-DSP (160 pairs, 307 element writes checked); with the mend merged on a scratch
tree it passes at both.

Element transfers by shape (``lsu_axi``, ``lsu_coal_chk``; written from :doc:`units/lsu`,
"Element address generator" to "Element writes"): strided and indexed transfers are checked by
the elements they carry, not against one transfer per element: no transfer crosses 4 KiB, every
beat of an idempotent read holds an element of the load, a device-page read is the next active
element below the resolved vl after commit, WSTRB is exactly the active in-bound element bytes
with their data and WLAST. ``lsu_coal_chk`` bounds the beats and bursts of each access by the
distinct beats and per-page runs of its elements, and an index read's start by 3 cycles after
its writer's word is written. Tests: ``scoal`` (the dense stride class), ``ssparse`` (zero,
negative, non-power-of-two and above-beat strides), ``icoal`` (indexed accesses whose elements
share beats), ``ichain`` (index registers written by the instruction before). Planted faults in
a copy of the RTL (Sensor-Hub): an ARLEN one too long at a page's last beat (``unit``: "crosses a
4 KiB boundary"), one extra WSTRB byte on element stores (``sdirect``), masked device loads
reading inactive elements (``sdirect``): each is caught. ``ssparse``, ``icoal`` and ``ichain``
fail on this tree as listed (not built).

Index query and index read ``sb_id`` (``lsu_hz``, ``lsu_vrf``; the bench with the three index
streams and the index query, ``python3 dv/run_tests.py --build-dir build --config sensor_hub
--config edge_dsp --bench lsu --test '*/lsu/*' -j 1``): Sensor-Hub 57 passed and Edge-DSP 57
passed; ``ichain`` passes at both (Sensor-Hub: 16 accesses measured, none over 3 cycles, largest
2 cycles; 6,285 queries, 6,220 answered wait); ``ssparse`` and ``icoal`` fail as listed; the 13
``eseg*`` tests fail at both (the classes are not built), Sensor-Hub ``esegflush`` moreover with
"AR 0000000080004ff0 len 0 size 4 belongs to no load" two cycles after the flush of a
``vluxei32`` whose element reads were in flight (not analysed further; for the LSU's designer).
Planted faults in a scratch copy of the RTL (``pip_lsu_ixr``, each behind a plusarg, one
Sensor-Hub build, not committed): the check stream ignores ``i_ixq_wait``: ``ichain`` and
``indexed`` fail ("index read of word 24: no live indexed instruction reads it whose older
writers of it have written it"); an index read's ``sb_id`` taken from the current ``i_sb_head``
instead of the request register (the rule before): ``indexed`` fails ("index read of word 14:
sb_id 0, i_sb_head 7 at its load"), ``ichain`` passes (no retirement while its reads wait).

Not covered by this bench: the
translation request sequence per instruction is not compared with a list (a missing or extra
request shows as a hang, a wrong resolution or the agent's limit check); W beats are checked
through the memory image and later loads, not beat by beat; device accesses are checked to wait
for commit, not for element order; the read data buffer is checked through the beats of live
loads outstanding, not slot by slot; MBIST and scan of the read data buffer; coverage is not
collected by this bench.

Mutants
-------

``make mutants`` (``dv/mutants/mutants.mk``, ``dv/mutants/run.py``) measures whether the unit
tests catch faults: 30 one-line faults in the RTL, drawn once at random, planted behind run-time
guards in one copy of the tree and run against their units' tests. They are deliberate test
faults; none is ever written into ``rtl/``.

Draw (``dv/mutants/draw.py``, its docstring gives the procedure in full). Seed 20261219, drawn
once on the tree of commit b90e3eb. Candidates are the code lines of every ``rtl/<unit>/*.sv``
except ``rtl/pkg`` (shared definitions and the configuration packages), the generated register
block (``pip_ctrl_regs``, ``pip_ctrl_regs_pkg``) and the technology models
(``pip_fakeram_model``, ``pip_fakeregfile_model`` and the behavioural clock-gate latch
``pip_icg``); comments, assertion and cell-instance regions, declarations, loop headers and
generate conditions are left out. A fault is one operator or constant of the line replaced so
that the syntax and every width stay as they were (``==``/``!=``, ``<``/``<=``, ``>``/``>=``,
``&&``/``||``, ``&``/``|``, ``^`` to ``&``, ``+``/``-``, ``<<``/``>>``, ``~`` dropped,
``1'b0``/``1'b1``, ``'0``/``'1``). A line is control logic when it assigns a register that its
file resets (the coding standard resets control state and no datapath register) or its
``_nxt`` signal, or when the signal it assigns, the condition it tests or the one-bit condition
it computes has a name part such as valid, ready, state, cnt, ptr, credit, grant, req, hazard,
kill, full or pop (``CONTROL_WORDS``); every other line is datapath. 1,261 control and 1,524
datapath lines were candidates; 15 of each class were drawn, every line of the class equally
likely, then one fault site of the line. A fault that adds a message to Verilator's ``-Wall``
lint of its module would not build, so it is put aside and another line drawn (none was).

Table: ``dv/mutants/mutants.tsv``, one row per mutant with its id, unit, file, line number at
the draw, occurrence, class, original and faulty line, bench, tests, draw, outcome and
resolution. A mutant is located by its file and the exact text of its original line, with its
occurrence among identical lines of the file (``k/n``), never by line number: ``run.py check``
fails when the line is not found exactly as recorded, as happens when a unit is rewritten after
the draw. ``draw.py --redraw <id>`` then draws a replacement in the same unit and class with
``random.Random("20261219:<id>:<n>")`` (n counts the redraws of that id) and records the commit
and the redraw in the row.

Run. One configuration is enough: every drawn line is the same RTL at both, and Sensor-Hub's
builds are the smallest (``top_vpu`` at Sensor-Hub takes a sixth of the Edge-DSP Verilator
time), so the mutants run at Sensor-Hub. A drawn line that only Edge-DSP elaborates would have
to move to Edge-DSP with a reason in its row; none of the 30 is such a line. Each mutant's
tests are those of the bench in ``dv/tests/<bench>`` that instantiates the mutated module (the
cluster's files go to ``fma``, ``fpmisc``, ``div``, ``imul`` or ``seq_cluster``, ``rtl/common``
files to their ``common_*`` bench); ``rtl/ctrl``, ``rtl/top`` and the cluster's scalar port
``pip_cluster_sport``, which only ``pip_top`` instantiates, run seven top-level tests at
Sensor-Hub (``directed``, ``rand_s1``, ``rand_mem``, ``axi_errors``, ``ordering``, ``quiesce``,
``rand_cluster_mix``), the permute unit's files three (``rand_perm``, ``rand_perm_mix``,
``perm_ecc``: its unit bench checks the previous permute specification). Tests that fail on the
unmutated tree (``dec/kill``, ``seq_cluster/a1_random_s1``, listed in the known issues) are left
out.

Mutant schemata. ``run.py build`` copies ``rtl/`` once to ``build/mutants/src`` (``dv/`` and
``lint/`` linked) and puts every mutant of the table into that one copy, each behind a run-time
guard: the right-hand side of the mutated assignment (or ``return``) becomes
``(pip_mut_pkg::sel == N) ? (<faulty>) : (<original>)``, where ``sel`` is a variable of a package
added to the copy's file lists and set at time 0 from the plusarg ``+pip_mutant=M<N>`` (0
without it). The guard exists only in the copy; ``rtl/`` never holds a fault. ``run.py check``
fails when a mutant's fault does not lie in such a right-hand side (all 30 do). The build then
builds every bench with mutants once from the copy through ``dv/run_tests.py --src-root`` at
the runner's C++ levels (objects compiled outside the Verilator output are shared between the
benches), in make's job slots, and runs the mutants' tests on it with no mutant selected,
the unmutated design: they must pass (a test listed as failing in doc/known-issues.rst is left
out of every mutant's set and named), and each test's run time gives its time-out for the
mutants (5 times that, at least 60 s). ``run.py one <id>`` then runs the mutant's tests on its
bench's simulator with ``+pip_mutant=<id>``, one after another in one job slot: the test that
killed it in the last recorded run first (the table's outcome column), then the shortest, until
the first failure. Killed means a test failed; a time-out is not a kill. So 10 builds serve the
30 mutants and the unmutated runs, where each bench had an unmutated build and each mutant its
own.
``run.py summary`` prints the table with this run's outcomes (``build/mutants/mutants.tsv``) and
``mutants: N killed, N survived, N equivalent, N waived``, and fails on a survivor that is
neither proved equivalent nor waived (at most two, each with a reason in its row) and on a
missing result. A survivor's row names its resolution: a new test (``test <bench>/<test>``), a
proof (``equivalent: <module>``), or a waiver with its reason. A proof is the mutant's own sby
file ``dv/mutants/proofs/<id>.sby.in`` when there is one (run.py fills in the repository's file
list and the mutated file with its module renamed ``<module>_mutant``), otherwise the generic
miter ``dv/mutants/proofs/equiv.sby.in`` of that module from the repository and from a copy with
the fault (abc pdr must prove every output equal in every cycle from the same initial state
under any inputs, resets included). A proof that does not end within its time-out fails.

Results. ``make -j3 mutants`` at Sensor-Hub on the tree of commit 9e01b14, on the shared
8-core machine at a load of 28 to 31, from an empty ``build/mutants``, outcomes recorded in
``dv/mutants/mutants.tsv`` by ``run.py summary --record``: ``mutants: 26 killed, 1 survived (1
listed in known issues), 1 equivalent, 2 waived``; the target passed (exit status 0), with M21
as the survivor listed in the known issues. The unmutated copy passed all 93 selected tests.
Killed: 13 of 15 control and 13 of 15 datapath mutants; 11 kills came from the RTL's own
assertions, 15 from the benches' checks against the reference model or an independent
computation, their watchdog or the harness's reset check. M06 is proved equivalent (below),
M13 and M27 are the two waivers, M21 survived (since proved equivalent, below).

M10 and M13 again after ``pip_lsu_fe`` moved their lines (287 and 291 to 311 and 314; the
killer of M10 recorded then, ``a_start_one``, is gone with the index streams), on the tree with
the index query, by ``run.py``'s own functions for these two rows and the LSU bench only (one
mutated copy holding both, ``build/mutants_m10m13``): the unmutated copy passed 57 of the 70
selected tests, the 13 ``eseg*`` tests failing as they do on the tree (not built) and left out
of both mutants' sets; M10 killed by ``xfault`` (a ``vse32`` resolved as a trap at element 1, the
model gives element 0), M13 survived (57 tests passed) and stays waived (``mk_cond`` still needs
``rs_r`` in a waiting state, which reset leaves idle). Outcomes written into the table by hand
in the format of ``run.py summary --record``; ``make mutants`` was not run.

Survivors of the earlier runs and what was done (each row's resolution column):

- M01 (``pip_vrf_ctrl``, reset value of the double-error count): the VRF checks skip the cycles
  right after a reset. New test ``vrf/reset_s26`` (``vrf_reset_test``): after drained random
  traffic with errors, a reset with every port idle; in init cycle 0 to the end of init the
  specification leaves nothing to report, so both counts, the ECC event and the bank-conflict
  count are zero and nothing is granted. Killed by it in this run.
- M08 (``pip_lsu_res``, the held write bus-error event refilled with ones): no test made a read
  and a write bus error in the same cycle, which the LSU specification ("Errors") defines. New
  test ``lsu/buserr_rw`` (a ``tests.list`` line: dense error ranges, loads and stores on eight
  pages in flight together, short latency); the bench has no cover point that proves the
  same-cycle case in a passing run. Killed by it in this run (a bus-error event of no committed
  instruction).
- M06 (``pip_hif``, reset value of the entry wrap bits): proved equivalent. The generic miter of
  ``pip_hif`` did not end (abc pdr 5 minutes alone, 15 minutes after signal correspondence; at a
  reduced configuration of 2 IB entries 1,650 flops were left after signal correspondence and
  pdr had not ended after 2 minutes either). Its own proof, ``dv/mutants/proofs/M06.sby.in``
  with the miter ``pip_hif_m06_miter.sv``, runs ``pip_hif`` and the mutated copy side by side
  at Sensor-Hub and asserts in every cycle, as one expression: equal outputs, equal registers
  except the wrap bit of an entry whose valid bit is clear, and equal valid bits. Every read of
  a wrap bit is qualified by its entry's valid bit and an allocation writes both, so the
  assertion is 1-inductive: smtbmc k-induction (bitwuzla) ends with PASS in 76 s wall in this
  run (yices had not ended after 9 minutes). The same proof fails at step 1 when the copy also
  resets the valid bits to ones (a planted non-equivalent fault, run by hand, not kept).
- M13 (``pip_lsu_fe``, reset value of ``mk_cond_r``) and M27 (``pip_seq_align``, ones instead of
  zero for a vs2 operand the micro-op does not read): waived, the two allowed, reasons in the
  table. Both are equivalent in the design but not at unit level, where the input that makes
  them equivalent (the IB tail after reset, the decoded micro-op) is free, so neither a test
  nor a unit-level proof can settle them.
- M14 (``pip_lsu_eag``, ``o_busy`` as an AND of walk state and output valid): the address
  generator then looks idle while it walks or drains with no element at its output. A kill
  does not show it (a killed walker is idle from the next cycle), and the load and store access
  walks are never stopped; only the check walk is, at its trap element, and only a masked
  access leaves a translation request in flight then (pass 1 pauses at the faulting element
  while the generator already requests the next element's page). With the mutant the next
  element access's check walk starts during that drain, the generator ignores the start and the
  access never resolves. The host flushes the younger entries at the trap, so only an entry
  dispatched again after the flush and before the MMU's response meets the drain. New test
  ``lsu/sdrain`` (``lsu_drain_test``): masked strided loads and stores at EEW 16, 32 and 64
  with a misaligned element 0 and element 1 on the next page, an MMU answering after 80 cycles
  and a fast memory; each access traps at element 0, is dropped, and the next one is dispatched
  again at once. It ends only when ``o_idle`` is high with nothing outstanding, and fails when
  fewer than 24 accesses trapped. It passes on the unmutated design (Sensor-Hub, seeds 75, 1, 2
  and 3 on a build of the schemata copy; seed 75 at both configurations through
  ``dv/run_tests.py``) and fails with M14 at each of the four seeds (watchdog at 40,001 cycles: a
  ``vsse16`` never resolved) and in this run.
- M15 (``pip_ctrl``, reset value of ``irq_r``): the control specification ("Reset") makes
  ``o_irq`` zero after reset. The top-level harness (``dv/tb/tb_harness.sv``) now checks in
  every top-level test that ``o_irq`` is low after every clock edge with reset asserted (the
  first reset and every reset under traffic). In this run it killed M15 in ``directed``, the
  first test run, at the first reset; by hand on the schemata build at Sensor-Hub,
  ``reset_traffic`` (three resets under traffic) and ``ctrl`` pass unmutated and fail with M15.
  Edge-DSP, a build of an unmodified copy of the tree (``dv/run_tests.py --src-root``): ``directed`` and ``reset_traffic`` pass with the check; ``ctrl`` fails
  only on its listed known issue (the read-latency histogram stimulus), not on the check.
- M21 (``pip_lsu_lda``, ``1 >>`` for ``1 <<`` in the element byte mask of element loads) was
  proved equivalent under the writeback's merge rule (k-induction, a miter of the load aligner
  that compared only the bytes of walked elements). Its line is gone: the load aligner of the
  dense strided path forms the element byte mask by compares, and M21 was redrawn (below) with
  its proof removed.
- Redraws: the dense strided path rewrote the lines of M21 and M24 (``pip_lsu_lda``) and of M30
  (``pip_lsu_eag``), so ``run.py check`` found them no longer; ``draw.py --redraw`` replaced
  each by a new draw in the same unit and class with its recorded seed: M21 ``pip_lsu_eag``
  (``smask``, ``+ 1`` for ``- 1``), M24 ``pip_lsu_lda`` (the beat count of an empty load,
  ``'1`` for ``'0``; a first redraw, a condition of ``pip_lsu_fe``, has no run-time guard), M30 ``pip_lsu_ld`` (``'1`` for ``'0``). Their outcomes are in the table.
- M07, M16, M17 and M23 (top-level tests) had no recorded outcome: killed in this run (table).
- M24 (``pip_lsu_lda``, the real-beat count ``h_nreal`` of an empty span load ``'1`` instead of
  ``'0``) survives its 73 LSU tests and is proved equivalent: ``dv/mutants/proofs/M24.sby.in``
  with the miter ``pip_lsu_lda_m24_miter.sv`` runs ``pip_lsu_lda`` and the mutated copy side by
  side at Sensor-Hub (every input free, resets included, every flop zero at the start) and
  asserts in every cycle equal registers and memory words of the two (``a_state``), the
  submodules' included (both queues, the segment field stepper, the bus-error check, the
  segment deinterleaver, and the strided and indexed segment state), except ``nreal_r`` while
  the beat stream is idle (``act_r`` clear), and equal outputs (``a_out``). The register is
  read only through ``b0_real``, which matters only while ``act_r`` is set, and an empty load
  leaves ``act_r`` clear (its total count is 0) while a load that sets it writes the same count
  in both, so the assertions are 1-inductive: smtbmc k-induction (bitwuzla, depth 2) ends with
  PASS, 99 to 130 s wall for the whole sby run at a machine load of about 15 (``run.py``'s
  proof step). Before the proof, a guard on a copy of the model whose state is all plain flops
  checks that ``a_state`` reads every flop of both copies directly, so a register added to the
  load aligner later stops the proof with its name. The same proof fails in the base case at
  step 1 when the copy carries a non-equivalent fault on the same line instead (one real beat
  fewer, ``h_nbeat - 1``; planted by hand in a scratch copy, not kept). Its resolution is
  ``equivalent: pip_lsu_lda``. ``run.py``'s build and ``one`` steps for M24 alone (the schemata
  copy with all 30 guards, only the LSU bench built, at Sensor-Hub): the 73 tests pass
  unmutated, and with M24 the outcome is "survived, 73 tests passed", the table's.

Cost. The same run, measured with ``/usr/bin/time -v make -j3 mutants``: 2,147 CPU seconds
(1,975 user, 172 system), 40 minutes wall on 3 job slots of the loaded machine. Of these, the 10
builds took 1,664 (``times:`` lines of the runner: ``top_vpu`` 864, ``lsu`` 312, ``fma`` 75,
``seq`` 61, ``fpmisc`` 54, ``hif`` 50, ``vrf`` 47, ``wb`` 42, ``dec`` 40, ``common_ram`` 13,
shared objects 107); the 93 unmutated test runs 330 s and the 184 mutant test runs 736 s of
wall time summed over runs (the CPU time is lower on the loaded machine), and the M06 proof
76 s wall. The run before the schemata, on the same machine at a load of 20 to 30, cost about
8,000 CPU seconds (7,600 of builds: 12 unmutated benches and 30 mutated builds, five of them
``top_vpu`` and twelve ``lsu``); it was not measured again. From the CPU seconds, a 2-core
machine needs about 18 minutes for ``make mutants`` (``taskset -c 0,1 make -j2 mutants`` was
not run). The target of 1,500 CPU seconds is missed on this machine by the ``top_vpu`` build
(40% of the total, at -O1 with the slow-path files unoptimized); it is listed in the known
issues.
In the 2-core ``.ci/run`` of "CI run time" (compile groups, ``--output-groups 8``) the 10
builds took 1,065 s CPU (``times:`` lines: ``top_vpu`` 405, ``lsu`` 202, ``fma`` 61, ``fpmisc``
55, ``seq`` 54, ``hif`` 43, ``vrf`` 46, ``wb`` 43, ``dec`` 39, ``common_ram`` 13, shared objects
105) and the 95 unmutated runs 171 s; the mutants' outcomes were those above.
