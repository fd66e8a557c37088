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

- ``*/top_vpu/clkgate`` -- the test expects the previous reset value of ``LANE_CG`` (EN = 0,
  gates closing only while quiesced); the control block now resets EN to all ones and closes an
  idle lane's gate without a quiesce (doc/registers.rst). The test is to be rewritten against
  the current register map and read the gated-cycle counters.
- ``edge_dsp/top_vpu/ctrl`` -- stimulus check: with the AXI R and B channels registered at the LSU's
  port (one cycle more of read latency) the test's reads fill 7 of the read-latency histogram's 8
  buckets ("the histogram check is incomplete"); the test does not force a latency for each
  bucket. No mismatch of a counter or register.
- ``edge_dsp/top_vpu/bench_perm`` -- vslideup.vx at LMUL 8 reaches 0.889 EG per cycle (target
  0.9; the other slides meet it) and vcompress.vm with vta = 0 0.400 (target 0.5): the tail steps
  after the pass take their own cycles.
- ``edge_dsp/top_vpu/bench_red`` -- vfredosum.vs FP32 at LMUL 8, vl 128 takes 5.102 cycles per
  element (target at most 5): 5 cycles per element plus the fixed start and end of the
  instruction. vfredusum and vredsum meet their targets.
- ``edge_dsp/top_vpu/bench_stride`` -- strided accesses move one element per narrow transfer
  (not coalesced per beat): vlse32 0.571 and vsse32 0.190 elements per cycle against 3.
- ``edge_dsp/top_vpu/bench_index`` -- indexed accesses are not coalesced and read their indices
  only once every older instruction has retired: vluxei32 0.267, vsuxei32 0.143 elements per
  cycle against 0.5; 147 cycles from the index writer's first EG write to the first index read
  against 3.
- ``*/perm/latency`` -- the permute unit bench checks the latencies of the previous permute
  specification (FP reductions in element order on one private FMA); the unit now runs the
  tree-ordered FP reductions of the current specification. The bench is to be rewritten from
  it.
- ``*/perm/random_s1`` -- the bench's step plan of vcompress follows the previous
  specification (the tail now starts at the first word the pass left unwritten, from the packed
  count), so its step checks fail; no data mismatch is reported.
- ``*/perm/random_s2`` -- as ``random_s1``.
- ``*/perm/random_s3`` -- as ``random_s1``.
- ``*/perm/random_s4`` -- as ``random_s1``.
- ``*/perm/reset`` -- as ``random_s1``.
- ``*/perm/dec_ranges`` -- as ``random_s1``.
- ``sensor_hub/top_vpu/rand_elem_mix`` -- bus-error address of a store: the RTL reports the first
  strobed byte of the errored burst (AXI's response covers the whole burst, the LSU
  specification's rule), the model the first element whose own bytes lie in the error range
  (0x...3ec against 0x...3f0 in this run); the model has no burst boundaries. One of the two is
  to change so that both follow the LSU specification's definition.
- ``edge_dsp/lsu/buserr_rw`` -- the LSU bench expects a load's bus-error event before its
  completion; the load check that finds the first errored element scans the errored beat's
  elements and reports up to DB + 2 cycles after the beat, which can follow the completion, so
  the bench sees an event of an instruction it has already retired.
- ``edge_dsp/coverage/cover_points`` -- 2,760 of 3,265 cover-point bins hit; 95 bins not hit are
  not in the test plan's list of bins not hit with a reason (crosses of ARITH1 operations with
  LMUL and of scalar-port operations with their format at Edge-DSP, which the Sensor-Hub list
  did not need). Line and branch coverage of every unit is above 90%.
- ``sensor_hub/coverage/cover_points`` -- 2,752 of 3,265 bins hit; 5 bins not hit are not in the
  test plan's list (vstart x one VALU operation, four scalar-port operation x format crosses):
  the merged tests' instruction mix moved. Line and branch coverage of every unit is above 90%.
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

- Permute rates (``bench_perm``) and the ordered FP sum (``bench_red``): see their items above.
- Strided and indexed accesses at memory rate (``bench_stride``, ``bench_index``): not coalesced;
  see their items above.
- vcompress.vm at LMUL 8 below 0.5 EG per cycle when few elements are selected (0.47 with none
  selected, measured by the permute unit's designer on the unit alone).
- Area: Sensor-Hub ``pip_top`` has 801,254 cells (hierarchical synthesis, ``make synth
  CONFIG=sensor_hub``) against its 350,000-cell target; Edge-DSP (target 700,000) was not
  synthesized. Units at
  Sensor-Hub after this round (``make synth CONFIG=sensor_hub SYN_TOP=<unit>``): ``pip_wb``
  45,085 (was 73,862), ``pip_seq`` 34,239 (was 37,540, three instances), ``pip_lsu`` 114,357
  (was 116,848), ``pip_hif`` 30,801 (was 31,185), ``pip_perm`` 101,565 (was 83,692: NLANES
  adder-only ``pip_fma`` instances for the tree-ordered reductions; a narrower private adder is
  the next step), ``pip_cluster_lane`` 83,566 (two instances). Storage not yet sized: the LSU's
  read table addresses and 4-entry stage queues, the IB records (need port-type changes), the
  sequencers' result-stage mask shifters.
- Timing at 500 MHz is not signed off. Sensor-Hub ``pip_top`` before placement (``make synth
  CONFIG=sensor_hub``): -436 ps at the slow corner, TNS -140,546 ps, register to register inside
  ``pip_perm``: the FP reduction engine drives the next level's adder requests straight from the
  results into the first stage of its adder-only ``pip_fma`` instances. Units synthesized alone at Sensor-Hub (slow corner,
  before placement, 40% port budgets): ``pip_sched`` hazard request to ``o_hz_ok`` -221 ps (port
  to port, judged in ``pip_top``; the look-ahead answer is not built), ``pip_cluster_lane``
  -108 ps from the registered scalar slot select (input to register), ``pip_lsu`` -133 ps from
  ``i_kill_tag`` (a register of ``pip_hif`` in ``pip_top``), ``pip_perm`` -8 ps ``i_rrsp`` to the
  vcpop register; ``pip_vrf_ctrl`` request to grant not measured after the changes. Edge-DSP
  ``pip_top`` was not synthesized (the machine's one synthesis slot was taken by unit runs).
- ``make pnr`` on Sensor-Hub was not run: the design is several times the 40,000 cells of a
  partition the flow routes in an hour, and the hierarchical partitioning proposed in
  doc/units/syn.rst (per-block constraints, wrapper modules) is not built. No netlist smoke
  test exists yet: the top-level bench compares VRF writes through probes bound into
  ``pip_wb`` and ``pip_vrf_ctrl``, which a netlist does not have; a probe-free mode checking
  completions and the memory image is needed.
- Coverage data files of size zero: in one ``make lint test elab coverage formal mutants`` run
  of the merged tree (8 cores), 153 tests left an empty ``.cov.dat``; ``make coverage`` now
  treats an empty file as missing data and runs the test again (it then reported the figures of
  the README). The cause is not traced.
- CI time: no complete run of the six targets was measured (doc/test-plan.rst "CI run time":
  37 minutes wall when the mutant runs were stopped after 18 of 30). The aim is 30 minutes on 8
  cores and the limit 120 on 2 cores; ``make mutants`` alone costs about 8,000 CPU seconds (five
  mutants rebuild the top-level bench, twelve the LSU bench), so the limit on 2 cores is expected
  to be exceeded; building all mutants of one bench behind run-time switches is not built.
- Mutants M07, M16, M17 and M23 (top-level tests) have no recorded outcome: their runs were
  stopped with the others before they started.

Features not yet built
----------------------

- Strided and indexed accesses are not coalesced: every element is its own narrow single-beat
  transfer; indexed accesses read their index register only once every older instruction has
  retired, not once every older writer of the index register has written it.
- Segment loads and stores: next release; specified (doc/units/lsu.rst) and executed by the
  model, checked against Spike by ``spike_model``; not built in the RTL, where their encodings
  resolve as illegal.
- The scheduler's hazard answer is combinational from the sequencers' request registers
  (``pip_sched`` -221 ps as a unit); the look-ahead compare of the next micro-op's words is not
  built.
- Scan and MBIST opening the lane and unit clock gates are checked by the ICG bench and by
  construction only (the top-level harness ties them off).

Waived or skipped checks
------------------------

- Verilator's UNUSEDPARAM is waived for the packages in ``rtl/pkg`` (``lint/verilator.vlt``):
  they define constants of units not built yet and decoder table entries.
- Test builds waive Verilator warnings inside ``rtl/`` (``lint/verilator-test.vlt``): the RTL is
  checked by ``make lint``; class-based bench files carry inline waivers of UNUSEDSIGNAL and
  UNDRIVEN because Verilator does not see class members used through object handles.
- Coverage builds waive Verilator UNOPTFLAT in ``rtl/`` (``dv/coverage/coverage.vlt``):
  instrumented conditional operators that drive bits of a vector from other bits of it (the VRF
  arbiter's priority matrix) are evaluated by iteration.
- ``pip_lzc``, ``pip_popcount`` and ``pip_fma_csa`` are not instrumented for coverage:
  instrumented, their bit-level cycles made the FMA bench's normalization assertion fail;
  ``common_count`` and ``fma`` check their function. Line and branch coverage have no points on
  continuous assignments without a conditional operator; toggle coverage is not measured.
- The Spike build used here raises an illegal-instruction trap for vector arithmetic with
  vstart != 0 (allowed by the vector specification), and its commit log has no line for a
  trapping instruction: vstart != 0 arithmetic and traps are checked against the reference
  model only, by the constrained-random tests, not against Spike.
- Spike does not log scalar fflags, so the model-versus-Spike comparison checks vector FP flags
  only where Spike reports them.
- Model versus Spike: the result element and the flags of vfredusum, vfwredusum, vfredmin and
  vfredmax are not compared: the model follows the permute unit's documented tree order, Spike
  its own order (``spike_model`` prints a waiver line per result).
- The model's FP arithmetic was compared with the host FPU in four rounding modes; the RMM mode,
  which the host lacks, has directed checks only.
- The ``pip_wb`` proof of ``make formal`` is bounded (depth 16), not k-induction: it needs the
  result queues' occupancy, which ``pip_wb_resq`` does not show. ``pip_vrf_ctrl``'s registered
  grant stage is not proved. ``pip_arb_age`` is proved at N = 5 and N = 8 only. ``make eqy``
  (restructured counting cells against their earlier version) needs the repository's history
  and is not part of CI.
- Mutants M13 and M27 are waived (equivalent in the design, not provable at unit level; reasons
  in ``dv/mutants/mutants.tsv``).

Weaknesses found by review, not yet fixed
-----------------------------------------

- ``pip_top`` (about 900 lines) exceeds the coding standard's guide of about 600 lines per
  module; it is mostly port lists and instance connections.
- The bus-error address of a store with two errored write bursts: the RTL reports the first
  errored B response in arrival order (B responses of different IDs may return in any order),
  the model the first errored element in element order; the LSU bench accepts any address in the
  errored burst's 16-beat block.
- The VRF read arbiter grants as in two stages (logical port, then bank; now computed in one
  flat stage with the same grants): a request that loses at its port is not granted even when
  its bank is free.
- Instruction field positions in the decoder are literals.
- The writeback's stage before the VRF write (head select, age arbitration, select, SECDED
  encode) and the VALU's narrowing-clip stage 2 hold more than one 64-bit add's worth of logic;
  synthesized alone they meet timing before placement (+934 ps and +764 ps register to
  register, doc/units/syn.rst), which placement has not confirmed.
- Tags in flight are unique only while ``SB_DEPTH <= IB_DEPTH``; Sensor-Hub sits at that limit.
- The writeback's queue bodies are flop arrays with MBIST tied off; elaboration stops if one
  would need a macro. The sequencer's metadata queue keeps FU_LAT + 2 entries, one more than its
  loop needs (``pip_fifo`` takes no push into a full queue in the cycle it is popped).
- ``pip_top_checker``'s X rules (``R_AXI_X``, ``R_HOST_X``, ``R_APB_X``) cannot fire in the
  two-state simulator and have not been exercised.
- The ``duplicates`` tool finds repeated blocks beyond port lists: the EG stepping of
  ``pip_lsu_ld`` and ``pip_lsu_st``, the bench harnesses of ``tb_harness`` and ``tb_lsu``, the
  directed-program scaffolding of the LSU bench's strided, fault-only-first and indexed tests,
  the address-pattern code of ``host_rand_seq`` and ``lsu_rand_seq``, and the range helpers of
  ``cl_sb`` and ``perm_sb``; they are to be factored into shared modules and classes.
  ``host_rand_seq`` is one class of about 1,500 lines.
- The verification sources (benches, agents, reference model, runner) are larger than the RTL.
- The FP units check an invalid ``frm`` (5 .. 7) and the FP16 operation shapes only by
  assertions; the decoder keeps both from reaching them.
- ``clkgate`` does not read the gated lane-cycle and unit-cycle counters (``CG_LANE_GATED``,
  ``CG_UNIT_GATED``).
- Two stimulus-gap entries of the test plan's list of cover-point bins not hit are broad
  patterns (scalar operation x rounding mode, ARITH2 x vstart), so a new gap in those crosses
  would pass unnoticed.
- ``sensor_hub/seq_cluster/a1_scalar``'s coverage check (fflags bit 2 raised) depends on the
  instruction mix of its seed's timing.
