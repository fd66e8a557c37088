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

- ``edge_dsp/top_vpu/bench_index`` -- vsuxei32 0.182 elements per cycle against 0.5: every
  indexed store element is its own write burst, and 8 write bursts against write responses 40
  cycles after the last W beat allow at most 0.2; vluxei32 (0.540) and the index chaining
  latency (2 cycles) meet their targets.
- ``*/lsu/ssparse`` -- strided accesses outside the dense stride class (a stride that is zero,
  negative, not a power of two or above DLEN/8 bytes) move one element per narrow transfer also
  where elements share a beat (LSU specification, "Not built yet").
- ``*/lsu/icoal`` -- indexed accesses move one element per narrow transfer (not coalesced per
  beat).

Missed targets
--------------

- Indexed stores at memory rate (``bench_index``, vsuxei32): see its item above. Dense strided
  accesses meet their figures (``make test``, ``bench_stride`` at Edge-DSP: vlse32 4.000 and vsse32
  3.368 elements per cycle against 3), and so do segment accesses (``bench_seg``: vlseg4e32 R busy
  1.000, vsseg2e32 1.000 of the write port bound).
- Read bursts in flight at Edge-DSP: a unit-stride stream of 16-beat bursts has at most 16 in
  flight (one burst per LSU queue entry; the 256-beat read data buffer), 12.95 on average, not
  the requirements' 24; 24 are in flight only with bursts of at most 10 beats. The read rate is
  not limited by it: R busy 100% against 40- and 200-cycle memories (``make test``,
  ``lsu/perf`` and ``lsu/perf200``). Sensor-Hub has its 8 read bursts in flight; its
  unit-stride read rate against a 200-cycle memory is 33.0% of the R channel (``lsu/perf200``),
  bound by those 8 bursts of at most 8 beats per access (100% at 40 cycles).
- The read data buffer deviates from the architecture's table: 256 beats at Edge-DSP and 128 at
  Sensor-Hub instead of 64 and 16 (LSU specification, "Queue and buffer sizes", where the
  deviation is argued: full read rate up to 252 cycles at Edge-DSP, 8 bursts of 16 beats at
  Sensor-Hub). Its area: at Sensor-Hub two fakeregfile_128x64 and ``u_lsu.u_ldp.u_rdb`` 7,751
  cells, 1,167 flops, 1,030 um^2 of standard cells (``make synth CONFIG=sensor_hub``); at
  Edge-DSP eight fakeregfile_128x64, estimated from the RAM wrapper's rule at about 3,600 um^2
  more, not synthesized.
- vcompress.vm at LMUL 8 below 0.5 EG per cycle when few elements are selected (0.47 with none
  selected, measured by the permute unit's designer on the unit alone).
- Area: Sensor-Hub ``pip_top`` has 684,738 cells (26 macros: 24 fakeregfile_32x46, 2
  fakeregfile_128x64), 75,242 flops, 91,152 um^2 (``make synth CONFIG=sensor_hub``, hierarchical, on
  the RTL of commit cc4ebc9) against its 350,000-cell target: ``u_lsu`` 184,995, ``u_perm`` 86,425,
  each ``u_cluster_lane`` about 84,430, the three sequencers 89,037, ``u_wb`` 31,234, ``u_hif``
  27,392, the scheduler 24,929, ``u_ctrl`` 13,566, each ``u_valu_lane`` about 11,430, each
  ``u_vrf_slice`` about 9,830, ``u_vrf_ctrl`` 9,004. Edge-DSP ``pip_top`` (``make synth``, on the
  RTL of the previous release step): 1,490,654 cells, 152,487 flops against its 700,000-cell target.
  Storage not yet sized: the LSU's read table addresses and stage queues, the IB records
  (doc/units/hif.rst).
- Timing at 500 MHz is not signed off. Sensor-Hub ``pip_top`` (the area figure's run): -214 ps at
  the slow corner, TNS -22,858 ps, every failing path among the ten worst register to register from
  the store splitter ``u_lsu.u_stp.u_ste`` into the index reader's store stream (``u_lsu.u_ixr``
  ``gen_stream[2]`` queue count, credits, output register); in to register +155 ps
  (``i_axi_arready`` to ``u_ixr`` ``out_r``), register to out +486 ps (``u_ctrl.u_regs``
  ``cpuif_addr`` to ``o_apb_prdata``), in to out +109 ps (``i_ord_tag`` to ``o_ord_ready``); fast
  corner setup +233 ps; hold before clock-tree synthesis at the fast corner -25 ps register to
  register (``u_seq_a2.u_res`` ``res_fflags_r`` to a result queue macro's ``wdata_in``), -53 ps in
  to register (``i_scan_en`` to a read data buffer macro's ``wen_in``), -29 ps register to out
  (``o_cpl_valid``), -48 ps in to out (``i_ord_valid`` to ``o_ord_ready``); -55 ps at the slow
  corner (``i_ord_store`` into ``u_cpl.u_ord`` ``store_r``). That store-stream path has been
  re-timed since at unit level (``make synth CONFIG=sensor_hub SYN_TOP=pip_lsu``): ``pip_lsu``
  register to register -92 ps before, +101 ps after, the splitter into the index reader +609 ps; the
  worst is now the load bus-error check's range arithmetic (``u_ldp.u_lda.u_lerr``, +101 to +146 ps,
  under the 150 ps margin); pip_top has not been synthesized on that RTL. Edge-DSP ``pip_top`` (its
  area figure's run): -481 ps, TNS -231,191 ps. Units alone at Sensor-Hub under 40% port budgets:
  ``pip_cluster_lane`` -91 ps (``i_s_sel`` into ``u_imul``'s first stage), ``pip_perm`` -48 ps
  (``i_hz_ok`` to ``o_hz_nxt``, port to port), ``pip_vrf_ctrl`` -175 ps (request to grant, port to
  port), ``pip_sched`` -145 ps (hazard ports). No placed timing exists.
- ``make pnr`` on Sensor-Hub has not passed. The only partition laid out, ``pip_div`` (17,612
  cells, one layout for both lanes) under ``syn/block.sdc`` (``make pnr CONFIG=sensor_hub
  SYN_TOP=pip_div``, one core), passed synthesis, floorplan, placement, clock-tree synthesis and
  global route (setup +141 ps) and was stopped 70% into detailed route's first iteration (1,981
  violations open) at the end of its 55-minute slot: no DRC count, no routed slack. At the
  measured rate of about 15,000 cells per hour on one core the 632,000 distinct cells of
  Sensor-Hub need about 42 hours of layout, ten times the 4-hour budget; the hierarchical block
  configurations of the partition plan (doc/units/syn.rst) are not built.
- The netlist smoke test (``make smoke NETLIST=...``, port-only bench) has run on unit netlists
  only: the Sensor-Hub ``pip_dec`` and ``pip_vrf_slice`` (8 fakeregfile_32x46) synthesis
  netlists pass both tests (doc/test-plan.rst, "Netlist smoke test"); Verilator had not
  finished elaborating the 778,409-cell Sensor-Hub ``pip_top`` netlist after 1 h 42 min
  (7.7 GB); no routed netlist has run. A unit netlist whose RTL ports are unpacked arrays
  (``pip_wb``: ``i_res``, ``o_res_credit``, ``o_vrf_wr``, ``o_wprog``) cannot take its RTL
  module's place: the netlist's ports are flat vectors and elaboration stops. Its two tests use
  neither the divider, the FMA, the FP miscellaneous unit nor the permute unit, and port-only
  mode checks no VRF write, final VRF, issue order or bus-error event.
- Hold at the ports is constrained (minimum input delay 20 ps, minimum output delay -30 ps in
  ``syn/pip_top.sdc`` and ``syn/block.sdc``) but not signed off: before placement every port
  class has negative hold at the fast corner (``make synth CONFIG=sensor_hub
  SYN_TOP=pip_vrf_slice``: -57 ps into macro inputs, -29 ps from output flops); no layout has
  run hold repair on them. The partition plan's assembly is not built, so no block-to-block hold
  path has been timed.

Features not yet built
----------------------

- Coalescing of sparse strided accesses (a stride that is zero, negative, not a power of two or
  above DLEN/8 bytes) and of indexed accesses: every element is its own narrow single-beat
  transfer, also where elements share a beat. Only the dense stride class moves beat-wise.
- Index readiness waits until every older instruction has left the IB, not only for the older
  writers of the index group (no scan of the IB entries; LSU specification, "Index reader").
- Device pages read by whole beats: span loads (unit-stride, mask, whole-register, unit-stride
  segment) and strided and indexed segment loads read whole beats of a device page, inactive
  elements and the bytes beside the elements included, and a partial span load whose first page
  faults still reads its device second page after commit (LSU specification, "Not built yet").
- MBIST opening the unit clock gates is checked by the ICG bench and by construction only (the
  ``mbist`` test needs only the lane gates open); scan opening the lane and unit gates is checked
  by ``top_vpu/scan``. What an unmapped MBIST select reads (zero) is not checked.
- The scheduler's two LSU hazard ports are same-cycle ports until ``pip_lsu_ld`` and
  ``pip_lsu_st`` present their next request (doc/units/sched.rst, "Same-cycle and look-ahead
  ports"); the arithmetic and PERM ports are look-ahead ports.
- ``pip_vrf_ctrl``'s read grant is combinational from the requests; a registered grant needs
  every VRF requester to present its next request a cycle early.
- The IB entry records stay in flops, read whole by the LSU feed and the issue register; a RAM
  body needs ports that carry only the fields each consumer reads, and at Edge-DSP two
  fakeregfile_32x46 copies (one per read point) would take less area than the flops but need
  each read point to know its next entry a cycle ahead (doc/units/hif.rst, "Entry storage").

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
  vfredmax are not compared when an element is active: the model follows the permute unit's
  documented tree order, Spike its own order (``spike_model`` prints a waiver line per result);
  without an active element they are compared.
- The model's FP arithmetic was compared with the host FPU in four rounding modes; the RMM mode,
  which the host lacks, has directed checks only.
- ``pip_vrf_ctrl``'s registered grant stage is not proved. ``pip_arb_age`` is proved at N = 5 and N
  = 8 only. ``make eqy`` (restructured counting cells against their earlier version) needs the
  repository's history and is not part of CI.
- Line and branch coverage leave out the if/else/case arms whose statement is a ``return`` (the
  ``report-arm`` line of ``dv/coverage/coverage.vlt``; 33 arms in ``rtl/``): Verilator's counter
  for such an arm sits after the ``return`` and never counts; the report fails if one is ever
  counted. Functions written to assign a result and return once would be measured.
- Mutants M13 and M27 are waived (equivalent in the design, not provable at unit level; reasons
  in ``dv/mutants/mutants.tsv``).

Weaknesses found by review, not yet fixed
-----------------------------------------

- ``pip_top`` (about 900 lines) exceeds the coding standard's guide of about 600 lines per
  module; it is mostly port lists and instance connections.
- The VRF read arbiter grants as in two stages (logical port, then bank; now computed in one
  flat stage with the same grants): a request that loses at its port is not granted even when
  its bank is free.
- Instruction field positions in the decoder are literals.
- The writeback's stage before the VRF write (head select, age arbitration, select, SECDED
  encode) and the VALU's narrowing-clip stage 2 hold more than one 64-bit add's worth of logic;
  synthesized alone they meet timing before placement (``pip_wb`` +633 ps register to register
  since its queue bodies follow the RAM wrapper's rule, the VALU +764 ps; doc/units/syn.rst),
  which placement has not confirmed.
- Tags in flight are unique only while ``SB_DEPTH <= IB_DEPTH``; Sensor-Hub sits at that limit.
- The sequencers' metadata queue bodies are flop arrays with MBIST tied off; elaboration stops
  if the RAM wrapper's flop/macro rule would give one macros.
- The kit's Verilog of the fakeregfile macros is unusable in netlist simulation (32x46 does not
  parse in Verilator and ignores the write mask; 64x64 and 128x64 have one-port pins), and the
  kit's sequential cell models (built from user-defined primitives) do not sample in Verilator
  as the RTL flops on the same lane clock do inside pip_top (exact scheduling not isolated):
  ``make smoke`` uses the project's models in ``dv/macros`` and ``dv/cells/asap7_seq.sv``, which
  have no timing; its ``DFFASRHQNx1`` takes a released asynchronous set or reset only at the
  next clock or asserting edge (no netlist uses that cell).
- The ``duplicates`` tool finds the three macro models of ``dv/macros`` (one instance of the
  project's model each, under a fixed module name and port list) and the cell models of
  ``dv/cells/asap7_seq.sv`` (cells that differ by drive strength only) alike.
- ``pip_top_checker``'s X rules (``R_AXI_X``, ``R_HOST_X``, ``R_APB_X``) cannot fire in the
  two-state simulator and have not been exercised.
- The ``duplicates`` tool finds, in the RTL, the EG stepping of ``pip_lsu_ld`` and ``pip_lsu_st``
  and the registered-head queue of ``pip_seq_mdq`` and ``pip_wb_resq``; in dv/, instruction
  tables of one row shape (``host_gen_fp``, ``host_gen_mul``, ``host_gen_valu``), the
  generators' common ending (legality check, destination note, return), the per-scenario knob
  assignments of the LSU bench's directed tests (data, not repeated logic), the new strided
  and indexed segment classes of the LSU bench against the element classes they follow, the
  netlist smoke top ``tb_top_smoke`` against ``tb_harness`` (the design's port connections,
  about 40 lines), the MBIST march loops of the writeback and top-level MBIST tests, and the
  register bank clock-gate and pre-token blocks repeated in ``pip_perm_gather``,
  ``pip_perm_slide`` and ``pip_perm_mask``.
- The verification sources (benches, agents, reference model, runner) are larger than the RTL.
- The FP units check an invalid ``frm`` (5 .. 7) and the FP16 operation shapes only by
  assertions; the decoder keeps both from reaching them.
- The LSU bench accepts any address in a store's errored burst's 16-beat block as its bus-error
  address (the top-level scoreboard gives each write burst to its store by AW order and strobed
  bytes).
- Stimulus goals of ``axi_errors`` (``store_buserr``), ``rand_elem_mix`` (a fault-only-first
  load trimmed, one trapped at element 0), ``rand_fof_flush`` (a TRIM with younger instructions
  in flight) and ``rand_index`` (``dup_store``) are met at their listed seeds but not at every
  seed (8-seed sweep per configuration: 1 and 3, 3 and 4, 1 and 0, 0 and 1 failures at Edge-DSP
  and Sensor-Hub). The one-field fault-only-first loads of ``host_gen_fof`` meet a load fault
  only while no older access has repaired its page; they could aim at the environment's kept
  load fault as the segment ones do.
- ``pip_lsu_st`` (about 684 lines), ``pip_lsu_lda`` (about 665) and ``pip_perm_fred`` (about
  640) exceed the coding standard's guide of about 600 lines per module.
- The planted sequencer fault of the register bank clock gates (the hazard-stage step gate
  enabled one stage early) is caught only by the design's own assertion ``a_hz_req_stable``, not
  by the ``seq`` bench's checker.
- The segment deinterleaver and interleaver (``pip_lsu_sdi``, ``pip_lsu_sil``) still hold two
  blocks of 8 EGs each (derived in the LSU specification, "Segment accesses").
- ``sensor_hub/seq_cluster/a1_scalar``'s coverage check (fflags bit 2 raised) depends on the
  instruction mix of its seed's timing.
- Lane clock gates stay open while the LSU drains the read bursts of flushed accesses (the
  gate's idle condition takes the LSU's ``o_idle``), up to the memory latency after a flush; a
  flag from the LSU for "no VRF access pending" would gate earlier.
- ``edge_dsp/lsu/esegreset`` fails at seeds 207 and 209 of a sweep of 200 to 215: the first
  program's segment loads read no segment piece of more than one beat (207) or none at all (209)
  before the resets, so the test's stimulus check fails; a stimulus weakness (its listed seed
  passes).
- The LSU bench attributes the group bursts of dense strided loads by the elements they carry,
  not by a model of the load access walk (as it does for sparse and segment loads): a skipped or
  repeated group burst over elements that are not required (inactive, or at or past the trap
  element) is not caught.
