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

Missed targets
--------------

- ``pip_vrf_ctrl`` request to RAM row address and ``pip_sched`` hazard answer: a VRF grant
  stage (``VRF_RD_LAT`` = 3) and a registered hazard answer were designed outside the suite; at
  ``VRF_RD_LAT`` = 3 the requesters' queues need one more entry each (``pip_seq``
  ``OPQ_DEPTH``, ``pip_lsu_st`` ``SDD``, ``pip_lsu_ld`` ``OLDD``) to keep the throughput
  targets, and the vrf, seq and seq_cluster benches hard-code a read latency of 2. Not landed.
- Timing at 500 MHz is not signed off. ``make synth`` (not part of CI) was run on the units and
  on Sensor-Hub ``pip_top``, whose worst post-synthesis setup slack before placement is +23 ps
  at the slow corner, on paths from host and AXI input ports. As units alone, three paths fail
  (slow corner, before placement): ``pip_lsu`` ``i_ord_tag`` to ``o_ord_ready`` (-469 ps, port
  to port), ``pip_vrf_ctrl`` request to RAM row address (-409 ps: bank arbitration and the RAM
  read share one cycle), ``pip_sched`` hazard request to ``o_hz_ok`` (-267 ps).
- ``make synth`` at Edge-DSP stopped at the flow's 4,096-bit memory limit (the IB entry array and
  the writeback result queues). Both are now per-entry registers, but ``make synth`` has not
  been run on ``pip_top`` since, at either configuration, nor with the shared cluster and the
  permute unit. Units synthesized alone before placement (``make synth SYN_TOP=<unit>``):
  ``pip_fma`` +53 ps at the slow corner on its request inputs (about 34,000 cells),
  ``pip_fpmisc`` +344 ps, ``pip_imul`` +186 ps, ``pip_div`` +524 ps; ``pip_perm`` not run.
- CI time: ``.ci/run`` took 31 minutes on an 8-core machine that was also running other
  builds (``make lint test elab`` on both configurations, 300 tests), against the aim of ten;
  the Verilator builds of the top-level, LSU and cluster benches dominate.
- ``make pnr`` on Sensor-Hub was not run: ``pip_top`` synthesized to about 214,000 cells before
  the shared cluster (per lane about 34,000 cells of FMA, 24,000 of multiplier, 16,500 of
  divider, 10,000 of FP miscellaneous unit) and the permute unit were added, far above the
  40,000 cells per partition that the flow routes, and no partitioning is defined.

Features not yet built
----------------------

- Indexed loads and stores: their encodings resolve as illegal; the LSU's index read port is
  idle.
- FP reductions use a private FMA and FP miscellaneous unit inside the permute unit, not lane
  FMAs borrowed through the cluster arbiter (a deviation from the architecture's section 7,
  argued in doc/units/perm.rst "Deviation"); ordered and unordered sums both run in element
  order, about 6 cycles per active element (4 for min/max).
- Permute unit throughput: slides and vcompress send at most 8 result tokens per 11 cycles,
  because a PERM result credit returns 10 cycles after it is taken and ``RESQ_DEPTH`` is 8 for
  PERM; vcompress with ``vta`` = 0 reads the old value of every destination word.
- Segment loads and stores: next release; their encodings resolve as illegal.
- Per-lane clock gates: the control block's enable bits are stored, but no clock gate is
  instantiated, so every lane is always clocked.
- Read-latency histogram: the LSU has no read-latency output yet, so those counters stay zero.
- The kernels fft, matrix, sigconv, variance and fft32 run on Spike and on the reference model
  (``spike_model`` bench) but not yet on the RTL (no top-level trace test for them). The RTL runs
  the fir, fir32, conv, ``int_arith`` and ``ldst_unit`` traces (``top_vpu/trace_*``).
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

- ``pip_top`` (about 840 lines) exceeds the coding standard's guide of about 600 lines per
  module; it is mostly port lists and instance connections.
- The bus-error event's address is the errored beat's address for reads and the burst's AWADDR
  for writes, while the reference model reports the byte address of the first errored element;
  the top-level scoreboard does not compare the address yet.
- The VRF read arbiter grants in two stages (logical port, then bank): a request that loses at
  its port is not granted even when its bank is free.
- Instruction field positions in the decoder are literals.
- The writeback's stage before the VRF write holds the queue read, byte merge, age arbitration
  and SECDED encode; the VALU's stage 2 on the narrowing-clip path holds rounding, clip detect
  and pack. Both are above one 64-bit add's worth of logic and need a timing check.
- Tags in flight are unique only while ``SB_DEPTH <= IB_DEPTH``; Sensor-Hub sits at that limit.
- The ``duplicates`` tool finds repeated blocks beyond port lists: the EG stepping of
  ``pip_lsu_ld`` and ``pip_lsu_st``, the flop arrays of ``pip_ram_1r1w`` and ``pip_ram_1rw``, the
  result merge of ``pip_perm_fred`` and ``pip_perm_red``, the bench harnesses of ``tb_harness``
  and ``tb_lsu``, and token checks copied from the ``seq`` bench into ``seq_cluster`` and
  ``perm``; they are to be factored into shared modules and classes.
- The verification sources (benches, agents, reference model: about 34,000 lines) are larger
  than the RTL (about 30,000 lines).
- The FP units check an invalid ``frm`` (5 .. 7) and the FP16 operation shapes only by
  assertions; the decoder keeps both from reaching them.
- The scalar port's divide latency (the wait behind the vector element in progress) is checked
  at the top level against a time-out only; the unit bench checks a bound of twice the unit's
  own latency.
- The sequencer-with-cluster bench (``seq_cluster``) answers hazard checks with an exact-word
  model (no WAR), and its ARITH1 lane responses have no element-level reference.
