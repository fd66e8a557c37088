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

- ``edge_dsp/top_vpu/bench_chain`` -- missed target: in the chained vle32/vadd.vv/vse32 loop the
  dependent vadd's first operand read request comes 10 cycles after the load's first EG write
  (target at most 3); the cause is not yet analysed.

Missed targets
--------------

- Chained vle32/vfmul/vse32 loop at Edge-DSP: the dependent instruction starts 10 cycles after
  its first element group (target at most 3), measured with vadd.vv in place of vfmul by
  ``make test`` (``top_vpu/bench_chain``); its throughput, 0.80 of the port bound, meets the
  target of 0.75.
- Independent FP32 vfmacc.vv at LMUL=4 (target at least 7 FMAs per cycle) and the host scalar
  fmadd.d under full vector FMA load (target at most 9 cycles): not measurable until the shared
  arithmetic cluster and ARITH2 are built.
- Timing at 500 MHz is not signed off. ``make synth`` (not part of CI) was run on the units and
  on Sensor-Hub ``pip_top``, whose worst post-synthesis setup slack before placement is +23 ps
  at the slow corner, on paths from host and AXI input ports. As units alone, three paths fail
  (slow corner, before placement): ``pip_lsu`` ``i_ord_tag`` to ``o_ord_ready`` (-469 ps, port
  to port), ``pip_vrf_ctrl`` request to RAM row address (-409 ps: bank arbitration and the RAM
  read share one cycle), ``pip_sched`` hazard request to ``o_hz_ok`` (-267 ps).
- ``make synth`` at Edge-DSP stops at the flow's 4,096-bit memory limit: the IB entry array
  (16 x 260 bits) and the writeback result queues (8 x 661 and 8 x 597 bits) are inferred as
  memories; they must be written as per-entry registers or split.
- CI time: ``.ci/run`` took 19 minutes on an 8-core machine (``make lint test elab`` on both
  configurations, 202 tests), against the aim of ten; the pip_top and LSU bench builds at
  Edge-DSP dominate.
- ``make pnr`` on Sensor-Hub was not run: ``pip_top`` synthesizes to about 214,000 cells, far
  above the 40,000 cells per partition that the flow routes, and no partitioning is defined.

Features not yet built
----------------------

- Shared arithmetic cluster (per-lane FMA, FP miscellaneous unit, integer multiplier,
  iterative divide/square root) with the ARITH1 and ARITH2 sequencer instances and the host
  scalar F/D/M port: the port answers with ``o_sreq_ready`` = 0; vector FP, multiply and divide
  instructions resolve as illegal-instruction traps.
- Permute and reduction unit (slides, vrgather, vcompress, reductions, vcpop, vfirst,
  vmsbf/vmsif/vmsof, viota, vmv.x.s, vfmv.f.s): these instructions resolve as illegal.
- Strided, indexed and fault-only-first loads and stores: the LSU's address path, read table and
  aligners are general, but these encodings resolve as illegal; the index read port is idle.
- Segment loads and stores: next release; their encodings resolve as illegal.
- Per-lane clock gates: the control block's enable bits are stored, but no clock gate is
  instantiated, so every lane is always clocked.
- Read-latency histogram: the LSU has no read-latency output yet, so those counters stay zero.
- The kernels fir, fft, conv, matrix, sigconv, variance, fir32 and fft32 run on Spike and on
  the reference model (``spike_model`` bench) but not on the RTL: they need multiply, FP or
  permute instructions. The RTL runs the ``int_arith`` and ``ldst_unit`` traces (VALU and
  unit-stride classes; other instructions in them trap as illegal in the RTL and the model).
- ARITH2 result credits: ``RESQ_DEPTH`` (8) sustains one micro-op per cycle for the 2-cycle
  VALU; the 5-cycle FMA needs 10 credits, so the depth must become per source when ARITH2 is
  built.
- Coverage, formal and mutant targets (later CI targets of the requirements) are not set up.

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

- ``pip_top`` (about 730 lines) and ``pip_lsu`` (661 lines) exceed the coding standard's guide
  of about 600 lines per module; both are mostly port lists and instance connections.
- The bus-error event's address is the errored beat's address for reads and the burst's AWADDR
  for writes, while the reference model reports the byte address of the first errored element;
  the top-level scoreboard does not compare the address yet.
- The VRF read arbiter grants in two stages (logical port, then bank): a request that loses at
  its port is not granted even when its bank is free.
- Instruction field positions in the decoder are literals, and the operation codes of ARITH1,
  ARITH2, PERM and the LSU are local to the decoder instead of enums in the shared package.
- The writeback's stage before the VRF write holds the queue read, byte merge, age arbitration
  and SECDED encode; the VALU's stage 2 on the narrowing-clip path holds rounding, clip detect
  and pack. Both are above one 64-bit add's worth of logic and need a timing check.
- Tags in flight are unique only while ``SB_DEPTH <= IB_DEPTH``; Sensor-Hub sits at that limit.
- The ``duplicates`` tool finds repeated blocks beyond port lists: the EG stepping of
  ``pip_lsu_ld`` and ``pip_lsu_st``, the flop arrays of ``pip_ram_1r1w`` and ``pip_ram_1rw``, and
  the bench harnesses of ``tb_harness`` and ``tb_lsu``; they are to be factored into shared
  modules and classes.
- The verification sources (benches, agents, reference model: about 21,500 lines) are larger
  than the RTL (about 18,200 lines) at this step; the RTL grows with the shared cluster, the
  permute unit and the rest of the LSU.
- The bank-conflict rate of three operand streams that start in the same bank is not yet
  measured by a benchmark of ``make test``.
