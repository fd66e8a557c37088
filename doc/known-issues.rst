Known issues
============

This is the project's single list of failing tests, missed targets, features not yet built
and waived or skipped checks: one item and one reason each. Work may land with items listed
here; an item goes when its cause is fixed.

Items of "Failing tests" name a test id in double back-quotes, followed by `` -- `` and the
reason::

    - ``<config>/<bench>/<test>`` -- reason

``<config>`` is ``edge_dsp``, ``sensor_hub`` or ``*`` (both). The test runner reads only that
section: a listed test that fails is reported as an expected failure and does not fail
``make test``; a listed test that passes is reported so that its item can be removed; any
other line in that section, apart from blank lines, comments (``..``) and indented
continuations of a reason, is an error.

Failing tests
-------------

- ``edge_dsp/top_vpu/bench_chain_vmul`` -- the chained vle32/vmul.vx/vse32 loop starts its
  consumer up to 7 cycles after the load's first EG write (target at most 3) at 0.88 of the
  port bound: the scoreboard is full in the loop, and a store frees its entry only at its last
  write response, so from iteration 22 on the vmul.vx is issued after that write. The vfmul.vf
  and vadd.vx loops start in 2 cycles.
- ``edge_dsp/top_vpu/bench_stride`` -- strided accesses move one element per narrow transfer
  (not coalesced per beat): vlse32 0.571 and vsse32 0.190 elements per cycle against 3.
- ``edge_dsp/top_vpu/bench_index`` -- indexed accesses are not coalesced and read their indices
  only once every older instruction has retired: vluxei32 0.267, vsuxei32 0.143 elements per
  cycle against 0.5; 147 cycles from the index writer's first EG write to the first index read
  against 3.
- ``*/perm/throughput`` -- the permute unit bench checks the throughput of the previous permute
  specification (8 result credits, FP reductions in element order); the unit now has 12 credits
  and the tree-ordered FP reductions. The bench is to be rewritten from the current
  specification.
- ``*/perm/latency`` -- as ``throughput``: the expected FP reduction times are those of the
  previous specification.
- ``*/perm/random_s1`` -- the bench's step plan of vcompress follows the previous
  specification (the tail now starts at the first word the pass left unwritten, from the packed
  count), so its step checks fail; no data mismatch is reported.
- ``*/perm/random_s2`` -- as ``random_s1``.
- ``*/perm/random_s3`` -- as ``random_s1``.
- ``*/perm/random_s4`` -- as ``random_s1``.
- ``*/perm/reset`` -- as ``random_s1``.
- ``*/perm/dec_ranges`` -- as ``random_s1``.
- ``sensor_hub/mutants/M06`` -- survives: the reset value of the IB entries' wrap bits is
  equivalent in the design by inspection (a wrap bit is read only with its entry's valid bit,
  which resets), but the sby miter of pip_hif did not end within 15 minutes, so it is not proved.
- ``sensor_hub/mutants/M14`` -- survives: no LSU bench test kills an element load during its
  translation and then checks the unit's idle output.
- ``sensor_hub/mutants/M15`` -- survives: no top-level check that the interrupt output is low
  after reset, as the control-block specification requires.
- ``sensor_hub/mutants/M21`` -- survives: the element byte mask of the load aligner's element
  path is changed without a test failing; not analysed.

Missed targets
--------------

- Chained vle32/vfmul/vse32 loop at Edge-DSP: the dependent-start figure (target at most 3
  cycles) is not measured, see the ``bench_chain`` item above; with vadd.vx as the consumer it
  is 2 cycles (``make test``, ``top_vpu/bench_chain_vadd``).

- Timing at 500 MHz is not signed off: no current ``pip_top`` figure exists at either
  configuration. ``make synth CONFIG=sensor_hub`` was stopped by the machine's out-of-memory
  killer (other builds held most of its memory) and ``make synth CONFIG=edge_dsp`` did not
  finish mapping in the time available. Units synthesized alone (``make synth
  SYN_TOP=<unit>``, Edge-DSP, slow corner, before placement; 40% port delays on every port)
  have no failing register-to-register path; failing port-to-port or port-to-register paths,
  which become internal paths in ``pip_top``: ``pip_vrf_ctrl`` request to grant -184 ps (the
  grant is combinational by protocol), ``pip_sched`` hazard request to ``o_hz_ok`` -241 ps,
  ``pip_cluster_lane`` scalar request input -240 ps, ``pip_perm`` ``i_v0`` to the reduction
  register -108 ps, ``pip_lsu`` ``i_commit_tag`` to the LSU queue's outstanding counters and the
  read buffer tail -298 ps (the ordering-handshake path ``i_ord_tag`` to ``o_ord_ready`` is now
  pipelined: +145 ps, measured before its last two fixes). Figures per unit in
  doc/units/syn.rst.
- ``make pnr`` on Sensor-Hub was not run: ``pip_top`` is estimated at about 700,000 cells at
  Sensor-Hub, at least 18 partitions of the flow's 40,000 cells; a partitioning with the flow's
  hierarchical mode is proposed in doc/units/syn.rst but not built (it needs per-block
  constraints and wrapper modules).
- CI time: ``.ci/run`` in a fresh clone took 17 minutes on 8 cores with no other builds (405
  tests), against the aim of ten (31 minutes before, on a loaded machine). The test runner
  schedules Verilator runs, C++ compiles and tests longest first in make's job slots and
  compiles shared objects once (doc/test-plan.rst "CI run time"). The Verilator run
  of the Edge-DSP top-level bench (about 6 minutes, most of it in one optimization pass over
  the combinational vectors of ``pip_lzc``, ``pip_fma_csa`` and ``pip_popcount``) bounds it.

Features not yet built
----------------------

- Indexed accesses read their index register only once every older instruction has retired
  (the condition of the masked fault scan), not once every older writer of the index register
  has written it, so each indexed access first drains the older work; ordered and unordered
  forms both run in element order, one narrow transfer per element.
- FP reductions use a private FMA and FP miscellaneous unit inside the permute unit, not lane
  FMAs borrowed through the cluster arbiter (a deviation from the architecture's section 7,
  argued in doc/units/perm.rst "Deviation"); ordered and unordered sums both run in element
  order, about 6 cycles per active element (4 for min/max).
- Permute unit throughput: slides and vcompress send at most 8 result tokens per 12 cycles,
  because a PERM result credit returns 11 cycles after it is taken (VRF read latency 3) and
  ``RESQ_DEPTH`` is 8 for PERM; vcompress with ``vta`` = 0 reads the old value of every
  destination word.
- Segment loads and stores: next release; their encodings resolve as illegal.
- Per-lane clock gates close only while the block is quiesced and drained (doc/units/ctrl.rst,
  "Not built"): gating an idle lane without a quiesce needs an IB-empty status that
  ``pip_hif`` does not report. Scan and MBIST opening the gates are checked by the ICG bench
  and by construction only (the top-level harness ties them off).
- Coverage, formal and mutant targets: every feature of the first release now runs at the top
  level, so the requirements add these three CI targets; they are not set up yet. Their
  covergroups sample PERM as one bin and strided, indexed and fault-only-first accesses as
  unit-stride ones.

Waived or skipped checks
------------------------

- Verilator's UNUSEDPARAM is waived for the packages in ``rtl/pkg`` (``lint/verilator.vlt``):
  they define constants of units not built yet and decoder table entries.
- Test builds waive Verilator warnings inside ``rtl/`` (``lint/verilator-test.vlt``): the RTL is
  checked by ``make lint``; class-based bench files carry inline waivers of UNUSEDSIGNAL and
  UNDRIVEN because Verilator does not see class members used through object handles.
- The Spike build used here raises an illegal-instruction trap for vector arithmetic with
  vstart != 0 (allowed by the vector specification), and its commit log has no line for a
  trapping instruction: vstart != 0 arithmetic and traps are checked against the reference
  model only, by the constrained-random tests, not against Spike.
- Spike does not log scalar fflags, so the model-versus-Spike comparison checks vector FP flags
  only where Spike reports them.
- The model's FP arithmetic was compared with the host FPU in four rounding modes; the RMM mode,
  which the host lacks, has directed checks only.

Weaknesses found by review, not yet fixed
-----------------------------------------

- ``pip_top`` (about 850 lines) exceeds the coding standard's guide of about 600 lines per
  module; it is mostly port lists and instance connections.
- The bus-error event's address is the errored beat's address for reads and the burst's AWADDR
  for writes, while the reference model reports the byte address of the first errored element;
  the top-level scoreboard does not compare the address yet.
- The VRF read arbiter grants as in two stages (logical port, then bank; now computed in one
  flat stage with the same grants): a request that loses at its port is not granted even when
  its bank is free.
- Instruction field positions in the decoder are literals.
- The writeback's stage before the VRF write (queue read, byte merge, age arbitration, SECDED
  encode) and the VALU's narrowing-clip stage 2 hold more than one 64-bit add's worth of logic;
  synthesized alone they meet timing before placement (+969 ps and +764 ps register to
  register, doc/units/syn.rst), which placement has not confirmed.
- Tags in flight are unique only while ``SB_DEPTH <= IB_DEPTH``; Sensor-Hub sits at that limit.
- The ``duplicates`` tool finds repeated blocks beyond port lists: the EG stepping of
  ``pip_lsu_ld`` and ``pip_lsu_st``, the bench harnesses of ``tb_harness`` and ``tb_lsu``, the
  directed-program scaffolding of the LSU bench's strided, fault-only-first and indexed tests,
  and the address-pattern code of ``host_rand_seq`` and ``lsu_rand_seq``; they are to be factored
  into shared modules and classes. ``host_rand_seq`` is one class of about 1,500 lines.
- The verification sources (benches, agents, reference model, runner: about 38,000 lines) are
  larger than the RTL (about 32,000 lines).
- The FP units check an invalid ``frm`` (5 .. 7) and the FP16 operation shapes only by
  assertions; the decoder keeps both from reaching them.
- The scalar port's divide latency (the wait behind the vector element in progress) is checked
  at the top level against a time-out only; the unit bench checks a bound of twice the unit's
  own latency.
- The sequencer-with-cluster bench (``seq_cluster``) answers hazard checks with an exact-word
  model (no WAR), and its ARITH1 lane responses have no element-level reference.
- The top-level host driver commits a fault-only-first load after its TRIM without flushing
  the younger instructions dispatched with the old vl (doc/host-interface.rst "Resolution");
  every snapshot is self-consistent, so the RTL and the model agree, but that host rule is not
  exercised at the top level.
- ``o_quiesce_ack`` could rise for one cycle while a dispatch accepted in the request's first
  cycle entered the IB; fixed in ``pip_hif`` and its bench's reference, but no test makes that
  cycle on purpose.
