Synthesis and layout
====================

``syn/`` holds the timing constraints and the OpenROAD flow settings of both configurations. The
flow is the stock OpenROAD-flow-scripts (``$FLOW_HOME``, platform asap7); nothing of the flow or
the kit is copied into the repository, and every output goes to ``build/syn/<config>/``.

Files
-----

=============================== =============================================================
file                            content
=============================== =============================================================
``syn/pip_top.sdc``             one 500 MHz clock (2,000 ps), 50 ps uncertainty, input and
                                output delay of 40% of the period on every port, 2 fF load
``syn/common.mk``               settings shared by both configurations (below)
``syn/edge_dsp/config.mk``      Edge-DSP: file list ``rtl/edge_dsp.f``, macro
                                fakeregfile_64x64 (LSU read data buffer, 64 x 256 bits)
``syn/sensor_hub/config.mk``    Sensor-Hub: file list ``rtl/sensor_hub.f``, no macro
``syn/synth_timing.tcl``        post-synthesis timing at both corners (``make synth``)
``syn/pnr_check.tcl``           checks of the routed design (``make pnr``)
=============================== =============================================================

Settings
--------

- Front end ``SYNTH_HDL_FRONTEND = slang`` with ``SYNTHESIS`` and ``PIP_ASAP7_CELLS`` defined:
  assertions are dropped, ``pip_icg`` instantiates ``ICGx1_ASAP7_75t_R`` and the RAM wrappers
  instantiate the kit's register-file macros above 4,096 bits (see :doc:`common`). The macros'
  LEF and Liberty files are the configuration's ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``.
- ``SYNTH_ARGS = -noabc`` and an empty ``ADDER_MAP_FILE``: the flow's own ABC run maps the
  logic against the Liberty files.
- Corners: mapping at ``CORNER = WC``; timing at ``CORNERS = WC BC`` with
  ``WC_LIB_FILES``/``BC_LIB_FILES`` = the platform's slow/fast NLDM libraries plus the macro
  libraries (single-corner, read at both).
- ``SYNTH_MEMORY_MAX_BITS`` keeps the flow's 4,096 bits: an inferred array above it stops
  synthesis (see Findings).
- Layout: ``MACRO_PLACE_HALO = 2 2``, ``CORE_UTILIZATION = 40``, ``PLACE_DENSITY = 0.60``,
  ``HOLD_SLACK_MARGIN = 20`` (ps): hold repair aims above zero, since the sign-off check
  re-times the routed design with extracted parasitics.

How to run
----------

``make synth [CONFIG=<config>]``
  Synthesizes pip_top of the configuration (default ``edge_dsp``), then times the netlist at
  the slow and fast corners. It prints the cell count (and macros), per corner the worst setup
  slack, TNS and worst hold slack, the worst setup slack of each path class (register to
  register, input to register, register to output, input to output), and the ten worst setup
  paths (start and end point). Full paths are in
  ``build/syn/<config>/reports/asap7/<top>/base/synth_timing_{WC,BC}.rpt``, logs in
  ``build/syn/<config>/<top>.{synth,timing}.log``. The target fails when yosys, openroad or the
  flow is missing, when synthesis fails, or when the summary lacks a corner or the cell count.
  It does not fail on negative slack: it is a report, and sign-off timing is ``make pnr``'s.

``make synth SYN_TOP=<module>``
  The same for one unit as its own top, with the same settings and SDC. The SDC's port budget
  then applies at the unit's ports: a path from an input to an output of a unit has 1,150 ps
  instead of the cycle it has between registers in pip_top, so port-to-port paths of a unit
  are judged in pip_top. ``SYN_F=<lists>`` adds file lists or files not yet in
  ``rtl/core.f``.

``make pnr``
  Sensor-Hub through the whole flow to detailed route (``route``), then ``syn/pnr_check.tcl``
  on the routed design: no unrouted net, no violation left in the router's DRC report, and no
  negative setup or hold slack at either corner with parasitics extracted by OpenRCX and
  propagated clocks. The last summary line says whether all held; the target fails otherwise.
  It is not part of CI (placement and routing take about an hour per 30,000 cells).

Method and limits of the post-synthesis numbers
-----------------------------------------------

Nothing is placed after synthesis: delays are cell delays into pin loads without wire
parasitics, clocks are ideal, and the resizer has not yet buffered or sized anything, so slack
shrinks after placement. Hold slack before clock-tree synthesis is informative only; hold is
repaired after CTS by the flow. Register names survive flattening (``u_sb.o_wr_ptr[25]``);
cells between them do not, so each path below names its start and end point and the logic the
RTL puts between them.

Results
-------

Units as their own tops, Edge-DSP, post-synthesis, 2,000 ps. Worst setup slack (ps) overall and
per path class; "--" where the unit has no path of that class. ``pip_hif`` and ``pip_wb`` were
run with ``SYNTH_MEMORY_MAX_BITS=8192`` on the command line, as diagnosis only (see Findings).

================ ======= ======= ======= ======= ======= ======= =======================
unit             cells   flops   WC      BC      WC      WC      WC in-out (port to port,
                                 worst   worst   reg-reg in-reg  judged in pip_top)
================ ======= ======= ======= ======= ======= ======= =======================
pip_dec            1,972     189     546     863   1,141     546  --
pip_hif           61,611   7,683     199     689     843     199  --
pip_sched         18,410   1,390    -267      53   1,254     500  -267
pip_seq (CH 0)    63,360  10,534     628     900   1,165     628  --
pip_valu_lane     10,979     349     151     665     834     151  --
pip_wb           156,046  28,689     210     695     770     210  --
pip_vrf_ctrl      16,861     814    -409     -15   1,228     408  -409
pip_vrf_slice     34,745   5,196     105     232   1,168     573  105
pip_lane          45,642   5,545     108     233     863     145  108
pip_lsu          128,559  16,368    -469     -36     372    -330  -469
================ ======= ======= ======= ======= ======= ======= =======================

Worst hold slack before CTS: 45 to 54 ps at WC and -2 to 2 ps at BC in every unit (ideal clocks;
repaired after CTS). ``pip_lsu`` holds the four fakeregfile_64x64 macros of the read data
buffer.

pip_top, post-synthesis, 2,000 ps (``make synth CONFIG=sensor_hub``; its largest inferred
array has 2,960 bits, so the flow's limit does not bind):

============ ======== ======= ======= ======= ======= ======= ======= ======= ========
config       cells    flops   area    WC      BC      WC      WC      WC      WC
                              um^2    worst   worst   reg-reg in-reg  reg-out in-out
============ ======== ======= ======= ======= ======= ======= ======= ======= ========
Sensor-Hub   213,678  31,057  28,037  23      198     405     38      732     23
============ ======== ======= ======= ======= ======= ======= ======= ======= ========

TNS is 0 at both corners. The worst setup paths at the slow corner:

============ ============================== ============================================= ======
slack (ps)   start                          end                                           levels
============ ============================== ============================================= ======
23           ``i_ord_tag[2]``               ``o_ord_ready``                               --
38           ``i_flush_tag[0]``             ``u_hif.u_ctrl.o_resol``                      --
69           ``i_commit_valid``             ``u_hif.u_ctrl.o_mfe``                        25
72           ``i_axi_rid[2]``               ``u_lsu.u_liq.out_r[1][5]``                   23
405          ``u_valu_lane.s1_op_r[5]``     ``u_valu_lane.o_rsp[28]`` (lane 0)            31
407          ``u_lsu.u_xlate.xq_ptr_r[1]``  ``u_lsu.u_xlate.o_xreq_vpn[51]``              26
============ ============================== ============================================= ======

Every path within 100 ps of the limit starts at a host or AXI input port, where the SDC leaves
1,150 ps; they will fail once placement adds wire delay (findings 1, 5 and 10). The register
paths inside the block keep about 400 ps. The VRF arbitration and hazard paths of findings 2
and 3, which fail as unit ports, pass inside pip_top with more than 400 ps.

Edge-DSP pip_top: see "What was not run".

Findings
--------

Failing and tight paths, each with the logic the RTL puts between its ends and a fix in the
RTL. Slack is at the slow corner before placement.

1. ``pip_lsu``: ``i_ord_tag`` -> ``o_ord_ready``, -469 ps (BC -36 ps). A host port to a host
   port through ``pip_lsu_ord``: the tag compare against every pending store and load and the
   reduction into ``o_ord_ready`` take 819 ps of logic where the SDC leaves 350 ps between the
   two host-side budgets. Both ends are pip_top ports, so the path is the same inside
   pip_top: Edge-DSP fails as above, Sensor-Hub passes by 23 ps. Fix: register the answer. The
   host holds ``i_ord_valid`` and ``i_ord_tag`` until ready, so compare the registered request
   and drive ``o_ord_ready`` from a flop one cycle later (one cycle more per ordered scalar
   access), or keep per-tag "older store pending" bits so that only a flop-to-port select
   remains.
2. ``pip_vrf_ctrl``: ``i_rreq`` / ``i_sb_head`` -> ``o_slc_raddr``, -409 ps as a unit
   (BC -15 ps, TNS -62,939 ps over all row-address bits). The age subtract
   ``(sb_id - sb_head)``, the port stage and the bank stage of ``pip_vrf_arb`` and the row
   multiplexer are one combinational path of 760 ps, and inside pip_top it continues into the
   bank's row multiplexer in every ``pip_vrf_slice``; the architecture's template gives bank
   request/grant and RAM read separate stages. Fix: register the grant and row (grant stage),
   read the banks in the next cycle and raise ``VRF_RD_LAT`` by one, or at least keep each
   requester's age as a register (it changes only when the head retires) so the subtract
   leaves the path.
3. ``pip_sched``: ``i_hz_req`` -> ``o_hz_ok``, -267 ps as a unit (BC +53 ps), six endpoints.
   The RAW/WAR/WAW compares of one request against the eight scoreboard entries and their
   reduction take 617 ps; ``o_hz_req`` leaves a register in ``pip_seq_ctrl`` and ``i_hz_ok``
   is used in the same cycle there, so inside pip_top the path is register, scheduler,
   sequencer issue logic, register. It is judged in pip_top; if it fails there, compute the
   per-entry compares against the next micro-op's words one cycle ahead (they depend on
   registers only) and keep only the final AND in the hazard cycle.
4. ``pip_lsu``: ``u_liq.o_cn`` -> ``u_ar.start_r``, +372 ps register to register with 1,458 ps
   of logic in 30 levels; ``i_kill_tag`` -> ``u_ar.start_r`` is -330 ps as a unit, but the
   kill tag leaves a register in ``pip_hif``, so about +370 ps inside pip_top. Wires after
   placement consume this slack. Fix: split the AR start computation of ``pip_lsu_ar`` (kill
   compare and start address) with a register.
5. ``pip_hif``: ``i_flush_tag`` -> ``u_ctrl.o_mfe``, +199 ps: a host port, the kill compare
   against the IB pointers and the LSU front-end pointer update (949 ps of logic); the host
   budget applies inside pip_top too, so this path stays this tight. Watch after placement;
   if it fails, register the flush and apply it one cycle later.
6. ``pip_valu_lane``: ``i_req`` -> ``s1_ovf_r`` / ``s1_res_r``, +151 ps as a unit: operand
   select and extension, the partitioned 64-bit add and the overflow and result select (985 ps
   of logic). ``i_req`` leaves a register in ``pip_seq_align``, so inside pip_top it has about
   700 ps more.
7. ``pip_vrf_slice`` / ``pip_lane``: ``i_mbist_rsel`` -> ``o_mbist_rdata``, +105 ps as a
   unit: the MBIST read-data select of the 4 banks, combinational from port to port.
8. Arrays above the flow's 4,096-bit limit stop synthesis of ``pip_hif`` (``ent_disp_r``,
   16 x 260 = 4,160 bits) and ``pip_wb`` (result queues in ``pip_fifo``, 8 x 661 = 5,288 and
   8 x 597 bits) at Edge-DSP, so ``make synth`` of Edge-DSP pip_top fails until they are
   fixed (Sensor-Hub's largest array has 2,960 bits). They are flop arrays by design (no
   macro is that wide), but yosys infers them as memories because they are written at a
   variable index. Fix in the RTL: write each entry of ``pip_fifo`` and of the IB arrays
   under its own decoded write enable in a generate loop (a register per entry), or split
   the IB entry into arrays below 4,096 bits.
9. Size: ``pip_wb`` has 156,046 cells, 26,440 of its 28,689 flops in the five result queues
   (8 x 661 bits each); ``pip_seq`` 63,360 cells per channel; ``pip_vrf_slice`` 34,745 per
   lane. Sensor-Hub pip_top has 213,678 cells and Edge-DSP several hundred thousand: far above
   the 40,000 cells per partition that ``make pnr`` is to route.
10. ``pip_hif``: ``i_commit_valid`` -> ``u_ctrl.o_mfe`` (+69 ps, 1,068 ps of logic in 25
    levels) and ``i_flush_tag`` -> ``u_ctrl.o_resol`` (+38 ps): host inputs that go through
    the commit/kill bookkeeping of the IB into the LSU front-end and resolution pointers in the
    same cycle. Fix: register ``i_commit_valid``, ``i_flush_valid`` and ``i_flush_tag`` at the
    port and apply them from the register (the host contract accepts them always, so a
    one-cycle delay inside the IB is invisible to the host apart from latency).
    ``pip_lsu``: ``i_axi_rid`` -> ``u_liq.out_r`` (+72 ps, 1,064 ps of logic): the read-table
    lookup of an R beat feeds the load issue queue in the same cycle; register the R channel
    (ID, data, last, response) once at the port, which costs a cycle of load latency but no
    throughput (RREADY stays high).

What was run and what was not
-----------------------------

- ``make synth SYN_TOP=<unit>`` at Edge-DSP for every unit in the first table; ``pip_hif``
  and ``pip_wb`` with ``SYNTH_MEMORY_MAX_BITS=8192`` on the command line (finding 8).
- ``make synth CONFIG=sensor_hub``: pip_top, second table.
- Edge-DSP pip_top: ``make synth`` stops at the memory check (finding 8). Run with
  ``SYNTH_MEMORY_MAX_BITS=8192`` as diagnosis, its synthesis had not finished the flow's ABC
  mapping after more than an hour; no Edge-DSP pip_top timing is reported here.
- ``make pnr`` (Sensor-Hub pip_top) was not run: at 213,678 cells it needs partitions of at
  most 40,000 cells, which the flow settings do not define yet. The target and
  ``syn/pnr_check.tcl`` were exercised on ``make pnr SYN_TOP=pip_dec`` only (4,889 cells
  after layout): no unrouted net, no router DRC violation, setup +409 ps (WC) and +822 ps
  (BC), hold +51 ps (WC) and -0.4 ps (BC, ``o_dec[42]`` to itself), so the check failed as it
  should. ``HOLD_SLACK_MARGIN`` was added after that run and has not been run yet.
- No gate-level smoke test of a netlist has been run.
- The numbers are those of the RTL at the time of the runs; the units were changing while
  they ran, so ``make synth`` gives the current figures.
