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
                                output delay of 40% of the period on every port (setup),
                                minimum input delay 20 ps and minimum output delay -30 ps
                                (hold, section "Hold at the ports"), 2 fF load
``syn/block.sdc``               the same clock with the partition budget of one block laid
                                out on its own (section "Block budget"), the same minimum
                                delays
``syn/common.mk``               settings shared by both configurations (below)
``syn/edge_dsp/config.mk``      Edge-DSP: file list ``rtl/edge_dsp.f``, macros
                                fakeregfile_32x46 and fakeregfile_128x64, as the RAM wrapper's
                                rule maps the RAMs (common-cells specification, "Flop or macro")
``syn/sensor_hub/config.mk``    Sensor-Hub: file list ``rtl/sensor_hub.f``, macros
                                fakeregfile_32x46 and fakeregfile_128x64, as the same rule maps
                                the RAMs; ``make elab`` checks both lists against the design
``syn/synth_timing.tcl``        post-synthesis timing at both corners (``make synth``)
``syn/pnr_check.tcl``           checks of the routed design (``make pnr``)
=============================== =============================================================

Settings
--------

- Front end ``SYNTH_HDL_FRONTEND = slang`` with ``SYNTHESIS`` and ``PIP_ASAP7_CELLS`` defined:
  assertions are dropped, ``pip_icg`` instantiates ``ICGx1_ASAP7_75t_R`` and the RAM wrappers
  instantiate the kit's register-file macros where their rule says so (see :doc:`common`,
  "Flop or macro"). The macros'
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
  the slow and fast corners. It prints the cell and flop counts (and macros), per corner the
  worst setup slack, TNS and worst hold slack, the worst setup and the worst hold slack of each
  path class (register to register, input to register, register to output, input to output)
  with the start and end point of its worst path, and the ten worst setup paths (start and
  end point). The worst hold paths of each class are in
  ``build/syn/<config>/reports/asap7/<top>/base/synth_timing_{WC,BC}_hold.rpt``. Full paths are in
  ``build/syn/<config>/reports/asap7/<top>/base/synth_timing_{WC,BC}.rpt``, logs in
  ``build/syn/<config>/<top>.{synth,timing}.log``. The target fails when yosys, openroad or the
  flow is missing, when synthesis fails, or when the summary lacks a corner or the cell count.
  It does not fail on negative slack: it is a report, and sign-off timing is ``make pnr``'s.
  Per corner it also prints the worst path of each class with its start and end point, and
  writes the ten worst register-to-register paths to ``synth_timing_{WC,BC}_reg.rpt`` beside
  the full report (at a unit's own top the port paths fill the ten worst overall).

``make synth SYN_TOP=<module>``
  The same for one unit as its own top, with the same settings and SDC. The SDC's port budget
  then applies at the unit's ports: a path from an input to an output of a unit has 1,150 ps
  instead of the cycle it has between registers in pip_top, so port-to-port paths of a unit
  are judged in pip_top. ``SYN_F=<lists>`` adds file lists or files not yet in
  ``rtl/core.f``.

``make pnr [SYN_TOP=<block>] [PNR_SMOKE=0]``
  Sensor-Hub (pip_top, or one partition block under ``syn/block.sdc``) through the whole flow
  to detailed route (``route``), then ``syn/pnr_check.tcl`` on the routed design: no unrouted
  net, no violation left in the router's DRC report, and no negative setup or hold slack at
  either corner with parasitics extracted by OpenRCX and propagated clocks. It prints the cell
  count, the core area and utilization (standard cells without fillers, decaps and well taps),
  per corner the worst setup and hold slack and the setup and hold TNS, and writes the routed
  netlist ``results/asap7/<top>/base/5_route.v``. Then the smoke step: ``make smoke`` on that
  netlist (:doc:`../test-plan`, "Netlist smoke test"; a block's netlist takes the place of its
  RTL in pip_top). The target fails unless the check's last summary line says that all held
  and the smoke step passed; ``PNR_SMOKE=0`` leaves the smoke step out, and the target then
  fails as well, since the gate is not checked. It is not part of CI (placement and routing
  take about an hour per 30,000 cells, the smoke build 20 to 60 minutes on a loaded machine).

Method and limits of the post-synthesis numbers
-----------------------------------------------

Nothing is placed after synthesis: delays are cell delays into pin loads without wire
parasitics, clocks are ideal, and the resizer has not yet buffered or sized anything, so slack
shrinks after placement. Hold slack before clock-tree synthesis is informative only; hold is
repaired after CTS by the flow. Hold figures of runs before the SDCs had minimum port delays
(every run below that does not say otherwise) check register-to-register paths only: with the
maximum delay also taken as the minimum, no port path could fail hold (section "Hold at the
ports"). Register names survive flattening (``u_sb.o_wr_ptr[25]``);
cells between them do not, so each path below names its start and end point and the logic the
RTL puts between them.

Results
-------

Units as their own tops, Edge-DSP, post-synthesis, 2,000 ps, measured on the RTL as it now
stands (``make synth SYN_TOP=<unit>``, default configuration Edge-DSP). Worst setup slack (ps)
overall and per path class; "--" where the unit has no path of that class. At a unit's own
top every port carries the SDC's 40% budget, so the in-reg, reg-out and in-out columns are
pessimistic and are judged in pip_top; the reg-reg column is real.

================ ======= ======= ======= ======= ======= ======= ======= =======
unit             cells   flops   WC      BC      WC      WC      WC      WC
                                 worst   worst   reg-reg in-reg  reg-out in-out
================ ======= ======= ======= ======= ======= ======= ======= =======
pip_dec            1,975     192     524     851   1,182     524   1,037  --
pip_valu_lane     10,665     349      74     635     764      74   1,013  --
pip_wb           161,751  29,976     281     732     969     281     701  --
pip_ctrl          12,681   2,487     294     322   1,216     671     466     294
pip_perm         138,761  12,229    -108     554     481    -108     563  --
pip_hif           60,415   7,683     219     707     890     219     558  --
pip_cluster_lane  81,746   5,221    -240     488     292    -240     795  --
================ ======= ======= ======= ======= ======= ======= ======= =======

No register-to-register path fails in these units. Two input-to-register paths fail, both
judged in pip_top, where their inputs leave flops: ``pip_perm`` from ``i_v0`` to the reduction
accumulator (-108 ps at WC, +554 ps at BC; finding 13) and ``pip_cluster_lane`` from the scalar
request ``i_s_unit`` into the first stages of lane 0's units (-240 ps at WC, TNS -129,581 ps,
+488 ps at BC; finding 15).

Worst hold slack before CTS: 24 to 54 ps at WC and -12 to 2 ps at BC in the units above (ideal
clocks; repaired after CTS). ``pip_cluster_top`` was not synthesized alone: it holds two
``pip_seq`` instances (rtl/seq, timed as ``pip_seq`` below) besides the ARITH1 control and the
host scalar port, and its datapath is ``pip_cluster_lane``.

The same table from an earlier state of the RTL (before the shared cluster and the permute unit
were integrated; ``pip_hif`` and ``pip_wb`` then ran with ``SYNTH_MEMORY_MAX_BITS=8192`` on the
command line, see finding 8). These units have changed since and were not run again here:

================ ======= ======= ======= ======= ======= ======= =======================
unit             cells   flops   WC      BC      WC      WC      WC in-out (port to port,
                                 worst   worst   reg-reg in-reg  judged in pip_top)
================ ======= ======= ======= ======= ======= ======= =======================
pip_sched         18,410   1,390    -267      53   1,254     500  -267
pip_seq (CH 0)    63,360  10,534     628     900   1,165     628  --
pip_vrf_ctrl      16,861     814    -409     -15   1,228     408  -409
pip_vrf_slice     34,745   5,196     105     232   1,168     573  105
pip_lane          45,642   5,545     108     233     863     145  108
pip_lsu          128,559  16,368    -469     -36     372    -330  -469
================ ======= ======= ======= ======= ======= ======= =======================

LSU and host interface at Sensor-Hub (``make synth CONFIG=sensor_hub SYN_TOP=pip_lsu`` and
``SYN_TOP=pip_hif``), post-synthesis, 2,000 ps; "before" is the RTL before the port registers,
the kill path, PC table and bus-error changes of the LSU and the flush decision of the host
interface, "after" the RTL with them:

================ ======= ======= ======= ======= ======= ======= ======= =======
unit             cells   flops   WC      BC      WC      WC      WC      WC
                                 worst   worst   reg-reg in-reg  reg-out in-out
================ ======= ======= ======= ======= ======= ======= ======= =======
pip_lsu before   116,848  16,453    -244     262     409    -244     722     167
pip_lsu after    114,357  15,759    -133     234     235    -133     661     111
pip_hif before    31,185   4,168     306     746     984     306     639  --
pip_hif after     30,801   4,168     394     791   1,082     394     620  --
================ ======= ======= ======= ======= ======= ======= ======= =======

The worst ``pip_lsu`` paths of that run start at ``i_commit_valid`` and end in the AR
generator's read-buffer tail (-244 ps), the LIQ's outstanding counters (-220 ps) and the AR
pointer (-211 ps): the commit of the same cycle entered the kill decision. The worst
``pip_hif`` path runs from ``i_flush_tag`` into the resolution pointer (+306 ps). After the
change no ``i_commit_*`` or AXI input is among the ten worst ``pip_lsu`` paths; the
worst (-133 ps at the unit's ports, TNS -2,371 ps, was -30,413 ps) runs from ``i_kill_tag``
through the kill decision into the LIQ's outstanding counters. In pip_top ``i_kill_tag`` is
``pip_hif``'s kill register, so the path has the whole cycle instead of the port budget (about
800 ps more). The register-to-register worst fell from 409 to 235 ps (front-end span pointer into
the LIQ's span fields; not touched by the change, still above the 150 ps placement margin).
``pip_hif``'s worst path now runs from ``i_flush_tag`` into the LSU-feed pointer (+394 ps);
``i_commit_valid`` no longer reaches the flush decision or the resolution register.

Kill path, next change (:doc:`lsu`, "LSU instruction queue"): the kill decision fed the AR
issue of the cycle, whose increment then passed the four incrementers and decrementers of each
outstanding counter in series; the counters now select one of out +- 1 and +- 2, formed from
the register, by the cycle's net change, and the AR walk's rewind tests the kill vector at its
own entry instead of comparing its distance with the survivor count. Not synthesized after the
change: ``make synth CONFIG=sensor_hub SYN_TOP=pip_lsu`` was queued behind the machine's
synthesis lock and had not run when this was written; the -133 ps above is the figure before it.

In the Edge-DSP units tables above ``pip_lsu`` held the read data buffer of that RTL (64 x
256) in four fakeregfile_64x64 macros. ``pip_lane`` was
measured before it held ``pip_cluster_lane``. The cluster's units alone, on the same earlier
RTL: ``pip_fma`` about 34,000 cells, +53 ps on its request inputs (in-reg), ``pip_imul`` about
24,000 cells, +186 ps, ``pip_div`` about 16,500 cells, +524 ps, ``pip_fpmisc`` about 10,000
cells, +344 ps.

Writeback and sequencer storage, the same unit before and after the result queues and operand
streams were sized to their loops (:doc:`wb`, "Result queues and credits"; :doc:`seq`, "Operand
streams"), measured with ``flock /tmp/pip-synth.lock make synth CONFIG=<config>
SYN_TOP=<unit> BUILD=build-syn`` on the two versions of the RTL (``pip_seq`` with its default
parameters, ARITH0). Worst setup slack (ps) at WC and BC, and WC register to register:

================ =========== ======= ======= ======= ======= ======= ===================
unit             config      RTL     cells   flops   WC      BC      WC reg-reg
                                                     worst   worst
================ =========== ======= ======= ======= ======= ======= ===================
pip_wb           Sensor-Hub  before   73,862  17,157     252     723     943
pip_wb           Sensor-Hub  after    45,085   7,997     273     725     934
pip_seq (CH 0)   Sensor-Hub  before   37,540   6,653     679     925   1,183
pip_seq (CH 0)   Sensor-Hub  after    34,239   5,693     645     901   1,142
pip_wb           Edge-DSP    before  161,751  29,976     281     732     969
pip_wb           Edge-DSP    after    80,776  14,620     219     701     897
pip_seq (CH 0)   Edge-DSP    before   63,360  10,534     628     900   1,165
pip_seq (CH 0)   Edge-DSP    after    60,686   9,676     612     895   1,127
================ =========== ======= ======= ======= ======= ======= ===================

The Edge-DSP "before" rows are the first and second units tables above (``pip_seq`` from the
earlier RTL).

The worst path of ``pip_wb`` in both versions starts at ``i_sb_head`` (the age reference, a
register of ``pip_sched`` inside pip_top, so about 800 ps more there) and ends in the channel's
codeword register ``wst_code_r``. Its worst register-to-register path is the stage before the
VRF write: after the change it runs from a queue's head-source register ``hd_ram_r`` through
the head select, the bank compare and age arbitration of the write channel, the one-hot select
and the SECDED encode into ``wst_code_r`` (+934 ps at WC), as before the change from the head
register through the merge (+943 ps): the merge left the stage, the head select entered it.
The stage holds about 1,000 ps of logic, less than a 64-bit add's worth; it is not split.
Hold before CTS: +50 ps (WC) and +1 ps (BC) in both versions of ``pip_wb``. The worst path of
``pip_seq`` after the change is an input path, ``i_iss`` into the instruction queue of
``pip_seq_ctrl`` (+645 ps, judged in pip_top), as before (``i_rrsp`` into a data queue, +679
ps); its worst register-to-register path now ends in the result register ``res_data_r`` of
``pip_seq_res``, which applies the merge (+1,142 ps). Hold +49 ps (WC), +1 ps (BC).
At Edge-DSP the same paths are the worst: ``pip_wb`` +219 ps from ``i_sb_head`` and +897 ps
register to register (``hd_ram_r`` -> ``wst_code_r``); ``pip_seq`` +612 ps from ``i_rrsp`` into
a data queue and +1,127 ps into ``res_data_r``.

RAM wrapper flop/macro rule (:doc:`common`, "Flop or macro"), Sensor-Hub. "Before" is the unit
inside the whole-chip run ``make synth CONFIG=sensor_hub`` of the RTL before the rule (pip_top
778,409 cells, 83,789 flops, no macro); "after" is ``flock /tmp/pip-synth.lock make synth
CONFIG=sensor_hub SYN_TOP=<unit>`` with the rule (``PIP_MACROS = fakeregfile_32x46``). Area is
the standard cells plus the macros' LEF area (102.1 um^2 each; with the 2 um placement halo
209.7 um^2). Slack in ps; at a unit's own top the ports carry the SDC's 40 % budget.

=================== ======== ======= ====== ========= ======== ======= ======= =============
unit                RTL      cells   flops  macros    area     WC      BC      WC reg-reg
                                                      um^2     worst   worst
=================== ======== ======= ====== ========= ======== ======= ======= =============
pip_vrf_slice       before   22,399  2,892  0         2,812    --      --      --
pip_vrf_slice       after    9,863   308    8 (32x46) 1,811    105     232     1,084
pip_wb              before   44,655  7,997  0         6,431    --      --      --
pip_wb              after    31,015  4,847  8 (32x46) 5,221    97      644     633
=================== ======== ======= ====== ========= ======== ======= ======= =============

With the halo counted, ``pip_vrf_slice`` takes 2,670 um^2 (993 of cells and eight macros) and
``pip_wb`` 6,081 um^2: both below the flops, the VRF bank by the margin its 19.6 % fill
predicts. ``pip_vrf_slice``'s worst register path is the stage after the RAM read: macro read
data through the SECDED decoder into the ECC flag register ``double_r`` (+1,084 ps, the
218 ps clock to read data included); its worst path overall is MBIST read select to MBIST read
data (port to port, +105 ps, judged in pip_top). ``pip_wb``'s worst register path now ends in
the write port of a flop body (ARITH0): the head source ``hd_ram_r`` through the head select,
allocation, pop, the body write enable and the wrapper's MBIST port-owner select into the body
word (+633 ps; before, with the MBIST select constant, the worst register path was +934 ps into
``wst_code_r``); its worst path
overall is ``i_sb_head`` into the same body (+97 ps, a register of ``pip_sched`` inside
pip_top). Hold before CTS: +49 ps and 0 ps (``pip_wb``), +54 ps and +3 ps
(``pip_vrf_slice``), WC and BC. Not run: pip_top with the rule, the LSU with its read data
buffer in three fakeregfile_32x46 (it was 11,092 cells, 2,176 flops, 1,572 um^2 of flops in the
run above), and any Edge-DSP unit.

pip_top, post-synthesis, 2,000 ps. The only complete pip_top figures are those of the earlier
RTL (``make synth CONFIG=sensor_hub``, before the shared cluster and the permute unit were
integrated; its largest inferred array had 2,960 bits):

============ ======== ======= ======= ======= ======= ======= ======= ======= ========
config       cells    flops   area    WC      BC      WC      WC      WC      WC
                              um^2    worst   worst   reg-reg in-reg  reg-out in-out
============ ======== ======= ======= ======= ======= ======= ======= ======= ========
Sensor-Hub   213,678  31,057  28,037  23      198     405     38      732     23
============ ======== ======= ======= ======= ======= ======= ======= ======= ========

TNS was 0 at both corners. The worst setup paths at the slow corner:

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

Every path within 100 ps of the limit started at a host or AXI input port, where the SDC leaves
1,150 ps; they will fail once placement adds wire delay (findings 1, 5 and 10). The register
paths inside the block kept about 400 ps. The VRF arbitration and hazard paths of findings 2
and 3, which fail as unit ports, passed inside pip_top with more than 400 ps.

``make synth`` keeps the unit
modules (``SYNTH_HIERARCHICAL``, keep size 2,000 NAND2 equivalents) and prints cells, flops and
area per unit instance (``synth: pip_top unit <instance> ...`` lines); checked on ``pip_dec``
alone (``make synth CONFIG=sensor_hub SYN_TOP=pip_dec SYNTH_MINIMUM_KEEP_SIZE=100``: 2,963
cells, of them 1,026 at its top level and 806 in ``u_chk``; flat it had 1,975).


Edge-DSP ``pip_top`` (``make synth``, hierarchical, on the RTL before the LSU front end's timing
change, the dense strided path, the scheduler's order keys and the segment block layout; Yosys
2 h 28 min and 4.5 GB peak on one core reserved for it, the whole target 2 h 38 min and 7.2 GB
peak): 1,490,654 cells (4 macros: the read data buffer's fakeregfile_64x64), 152,487 flops,
189,714 um^2, against the 700,000-cell target; slow corner worst -481 ps (TNS -231,191 ps),
register to register, every failing path starting at ``u_lsu.u_fe`` ``rs_ptr_r`` (into the
check walk's ``u_chk.u_eag`` ``st_r`` and the index reader's ``u_ixr`` group registers: the
paths the front end's timing change addresses); in to register +154 ps, register to out
+495 ps, in to out +97 ps (``i_ord_tag`` to ``o_ord_ready``); fast corner +227 ps, hold
+24 ps (WC) and -12 ps (BC) before clock-tree synthesis. Per unit: each of the four
``u_cluster_lane`` about 111,600 cells (``u_imul`` 37,350, ``u_fma.u_core64`` 32,900,
``u_fma.u_core32`` 10,000, the divider 17,300, the FP miscellaneous unit 9,900), ``u_perm``
187,697, ``u_lsu`` about 318,000 (``u_stp`` 103,741, ``u_ldp.u_lda`` 76,439, ``u_liq`` 37,695,
``u_fe`` 28,567), ``u_wb`` 79,645, ``u_seq_a2`` 57,693, ``u_seq_a0`` 52,624, ``u_seq_a1``
47,275, ``u_hif`` 54,195, each ``u_vrf_slice`` about 34,800, each ``u_valu_lane`` about
11,300, ``u_vrf_ctrl`` 16,942, ``u_ctrl`` 14,781, the scheduler about 23,400, ``u_dec`` 2,194.

``pip_lsu`` alone at Sensor-Hub with the front end's timing change, the dense strided path and
the segment block layout (``make synth CONFIG=sensor_hub SYN_TOP=pip_lsu``, 14 minutes on one
reserved core): 171,374 cells, 21,828 flops; slow corner -203 ps, TNS -17,163 ps, the worst
path ``i_kill_tag`` into the index reader's output register ``u_ixr`` ``out_r`` (in to
register; the kill decode reaches the reader's enables), register to register -39 ps
(``u_stp.u_ste`` into ``u_ixr``'s output register), register to out +726 ps, in to out +179 ps;
fast corner +267 ps, hold +44 ps (WC) and -2 ps (BC). The front end's resolution pointer paths
of the pip_top runs below (-366 ps and -481 ps) are no longer among the failing paths. Units:
``u_ldp`` 66,910 cells, ``u_stp`` 59,689, ``u_liq`` 16,827, ``u_fe`` 14,769, ``u_ixr`` 4,878.

``pip_lsu`` alone at Sensor-Hub with the 128-beat read data buffer in two fakeregfile_128x64
(``NUM_CORES=3 flock /work/synth.lock make synth CONFIG=sensor_hub SYN_TOP=pip_lsu``,
hierarchical, on the RTL of commit cc4ebc9 with ``PIP_MACROS = fakeregfile_32x46
fakeregfile_128x64``; Yosys 22 minutes and 1.3 GB peak on a machine shared with test runs).
With the earlier list (fakeregfile_32x46 alone) Yosys's ``read_slang`` of the same files and
defines stops at elaboration on the unknown module fakeregfile_128x64; with this one the target
elaborates and completes. 184,060 cells
(of them 2 macros, fakeregfile_128x64), 22,464 flops, 24,267 um^2 (``report_design_area``:
23,705 of standard cells and the macros' 562 of LEF area); slow corner worst -336 ps, TNS
-199,132 ps, input to register from ``i_kill_tag[1]`` into the index reader's stream queue
(``u_ixr`` ``gen_stream[1].u_q`` ``o_full``, ``o_count``, ``rd_ptr_r`` and ``cred_r``: the kill
decode reaches the queue's pointers and credits in one cycle); register to register -92 ps,
from the store splitter ``u_stp.u_ste`` into ``u_ixr`` ``gen_stream[2].u_q`` ``o_count``, the
store-stream path of the pip_top runs below; register to out +716 ps (``u_stp.u_wr`` to
``o_axi_wvalid``), in to out +161 ps (``i_ord_tag`` to ``o_ord_ready``); fast corner +259 ps
(``i_ord_tag`` to ``o_ord_ready``). Hold before clock-tree synthesis: -55 ps at the slow
corner (``i_ord_store`` into ``u_cpl.u_ord`` ``store_r``, input to register; register to
register +28 ps) and -53 ps at the fast corner (``i_scan_en`` to a macro's ``wen_in``; register
to register -15 ps, the read data register ``r_data_r`` to a macro's ``wdata_in``, whose 50 ps
hold the layout's hold repair is to cover). Units: ``u_stp`` 61,741 cells (``u_st`` 36,760,
``u_ste`` 18,050, ``u_wr`` 6,888), ``u_ldp.u_lda`` 34,832, ``u_liq`` 16,833, ``u_fe`` 16,235,
``u_ixr`` 15,437, ``u_ldp.u_ar`` 11,793, ``u_ldp.u_rdb`` 7,873 cells, 1,167 flops, 1,029 um^2
and the 2 macros, ``u_ldp.u_ld`` 7,492, ``u_xlate`` 1,838, ``u_cpl.u_ord`` 869, the top level
9,115.

The same unit run after the store splitter's take was moved off the index reader's pop and
credits (LSU specification, "Index reader": the two-slot output ring; "Store back end": the
splitter's walk constants), ``flock /work/synth.lock make synth CONFIG=sensor_hub SYN_TOP=pip_lsu
NUM_CORES=3 PIP_MACROS="fakeregfile_32x46 fakeregfile_128x64"`` on a copy of cc4ebc9 and on the
changed RTL, each path class read from the two netlists with OpenSTA at the slow corner
(before placement):

=============================================== ======================= ===================
path                                            cc4ebc9                 changed RTL
=============================================== ======================= ===================
``u_ste`` to ``u_ixr``                          -92 ps (queue pointer   +609 ps
                                                to ``gen_stream[2]``
                                                ``o_count``)
``u_ste`` to the W queue of ``u_st``            -91 ps                  +411 ps
``u_ste`` to its address generator              +52 ps                  +558 ps
``u_ixr`` to the address generator              +848 ps                 +699 ps (ring read)
``pip_lsu`` register to register, worst         -92 ps                  +101 ps
``pip_lsu`` in to register, worst               -336 ps                 -188 ps
cells / flops                                   184,060 / 22,464        187,670 / 22,674
=============================================== ======================= ===================

After the change the worst register to register paths are the load bus-error check's range
arithmetic behind the LIQ entry multiplexer (``u_ldp.u_lda.u_lerr``, the held entry index into
``hi_r``: +101 to +146 ps, under the 150 ps placement margin); the worst input path is
``i_kill_tag`` into the read address generator's ``va_r`` under the unit's port budget (in
pip_top ``i_kill_tag`` comes from the host interface's kill register). Sensor-Hub pip_top has not
been synthesized on the changed RTL.

Sensor-Hub ``pip_top`` with the RAM wrapper's rule and the 128-beat read data buffer
(``NUM_CORES=4 flock /work/synth.lock make synth CONFIG=sensor_hub``, hierarchical, the same
RTL and ``PIP_MACROS`` as the ``pip_lsu`` run above; Yosys 52 minutes and 2.9 GB peak, the
whole target 56 minutes and 3.4 GB peak, on a machine shared with test runs): 684,738 cells
against the 350,000-cell target, of them 26 macros (24 fakeregfile_32x46: 16 VRF, 8 result
queues; 2 fakeregfile_128x64: read data buffer), 75,242 flops, 91,152 um^2
(``report_design_area``: standard cells and the macros' LEF area). Slow corner worst -214 ps,
TNS -22,858 ps, every one of the ten worst paths register to register from the store splitter
``u_lsu.u_stp.u_ste`` into the index reader's store stream (``u_lsu.u_ixr``
``gen_stream[2].u_q`` ``o_count``, ``cred_r[2]`` and ``out_r[0]``); in to register +155 ps
(``i_axi_arready`` to ``u_lsu.u_ixr`` ``out_r[0]``), register to out +486 ps (``u_ctrl.u_regs``
``cpuif_addr`` to ``o_apb_prdata``), in to out +109 ps (``i_ord_tag`` to ``o_ord_ready``). Fast
corner setup +233 ps (in to out, the same path). Hold before clock-tree synthesis, fast corner:
register to register -25 ps (``u_cluster_top.u_seq_a2.u_res`` ``res_fflags_r`` to a result
queue macro's ``wdata_in`` in ``u_wb``), in to register -53 ps (``i_scan_en`` to a read data
buffer macro's ``wen_in``), register to out -29 ps (``u_wb.u_retire`` ``o_cpl_valid``), in to
out -48 ps (``i_ord_valid`` to ``o_ord_ready``); slow corner -55 ps (``i_ord_store`` into
``u_lsu.u_cpl.u_ord`` ``store_r``), register to register +24 ps. Per unit instance (cells,
flops, um^2 of standard cells, macros):

================================ ======== ======= ======== ======
instance                         cells    flops   um^2     macros
================================ ======== ======= ======== ======
u_lsu                            184,995  22,460  23,812   2
u_perm                            86,425   9,577  11,093   0
g_lane[1].u_lane.u_cluster_lane   84,537   5,402  10,668   0
g_lane[0].u_lane.u_cluster_lane   84,332   5,402  10,665   0
u_cluster_top.u_seq_a2            31,590   5,938   4,478   0
u_wb                              31,234   4,839   4,444   8
u_seq_a0                          30,218   5,204   4,113   0
u_cluster_top.u_seq_a1            27,229   5,239   3,842   0
u_hif                             27,392   4,505   3,683   0
u_sched (issue, sb, six hz)       24,929   1,407   2,922   0
u_ctrl                            13,566   2,506   2,040   0
g_lane[i].u_lane.u_valu_lane      11,341   349     1,226   0  (lane 0; lane 1 11,523)
g_lane[i].u_lane.u_vrf_slice       9,827   300       991   8  (lane 0; lane 1 9,832)
u_vrf_ctrl                         9,004   466     1,021   0
u_cluster_top.u_sport              3,366   774       524   0
u_dec                              2,072   185       254   0
(top level)                        1,300   14        126   0
================================ ======== ======= ======== ======

In ``u_lsu``: ``u_stp`` 62,092, ``u_ldp.u_lda`` 35,406, ``u_liq`` 16,848, ``u_fe`` 16,695,
``u_ixr`` 14,299, ``u_ldp.u_ar`` 12,229, ``u_ldp.u_rdb`` 7,751 and the 2 macros. In
``u_perm``: ``u_fred`` 30,151, ``u_red`` 18,265, ``u_slide`` 10,142. In each
``u_cluster_lane``: ``u_fma.u_core64`` about 25,360, ``u_imul`` about 23,530, ``u_fma.u_core32``
about 8,070, the divider about 15,000.

Sensor-Hub ``pip_top`` with the RAM wrapper's flop or macro rule, the cluster lane's area changes,
index chaining and strided and indexed segments (``make synth CONFIG=sensor_hub``,
hierarchical, commit fc529f7: before the register bank clock gates of the sequencers and the
permute unit and the segment load's field-position fix; Yosys 55 minutes, 3.1 GB peak, on one
core reserved for it): 689,026 cells, 27 macros (fakeregfile_32x46: 16 VRF, 3 read data buffer,
8 result queues), 74,254 flops, 91,165 um^2 (standard cells and macros) against the
350,000-cell target; slow corner worst -230 ps (TNS -44,228 ps), every failing path register to
register from the store splitter ``u_lsu.u_stp.u_ste`` into the index reader's store stream
(``u_lsu.u_ixr`` ``gen_stream[2]`` queue count, credits and output register: the splitter's
take reaches the stream's pop and refill in one cycle); in to register +127 ps, register to out
+517 ps, in to out +169 ps; fast corner +263 ps, hold +24 ps (WC) and -24 ps (BC) before
clock-tree synthesis. Per unit: each ``u_cluster_lane`` about 84,450, each ``u_vrf_slice``
9,880 and 8 macros, ``u_perm`` 94,362, ``u_lsu`` about 170,000 (``u_stp`` 61,944, ``u_ldp``
59,873 and 3 macros, ``u_fe`` 16,491, ``u_liq`` 16,811, ``u_ixr`` 14,299 with its three index
streams, 4,872 before), ``u_wb`` 31,931 and 8 macros, ``u_seq_a2`` 33,057, ``u_seq_a0``
30,772, ``u_seq_a1`` 28,367, ``u_hif`` 27,392, ``u_ctrl`` 13,635, ``u_vrf_ctrl`` 9,027.

Sensor-Hub ``pip_top`` with the LSU front end's timing change, the dense strided path, the
segment block layout and the scheduler's order keys (``make synth CONFIG=sensor_hub``,
hierarchical, on the RTL before the RAM wrapper's flop/macro rule, the register bank clock
gates, index chaining and strided and indexed segments; 54 minutes, Yosys 49 minutes and
3.2 GB peak, on one core reserved for it): 778,409 cells, 83,789 flops, 99,856 um^2, no macro;
slow corner worst -177 ps (TNS -8,448 ps), every failing path register to register from the
store splitter ``u_lsu.u_stp.u_ste`` into the index reader's queue count and credit registers
(``u_lsu.u_ixr``, which index chaining rewrote since); in to register +139 ps, register to out
+517 ps, in to out +160 ps; fast corner +256 ps, hold +24 ps (WC) and -12 ps (BC) before
clock-tree synthesis. Per unit: each ``u_cluster_lane`` about 112,650 (``u_imul`` 37,905,
``u_fma.u_core64`` 33,052, ``u_fma.u_core32`` 10,074), ``u_perm`` 94,714, ``u_lsu`` about
177,000 (``u_ldp`` 68,682, ``u_stp`` 59,444, ``u_liq`` 16,783, ``u_fe`` 14,838), ``u_wb``
44,655, ``u_seq_a2`` 33,092, ``u_seq_a0`` 30,861, ``u_seq_a1`` 28,206, ``u_hif`` 27,298, each
``u_vrf_slice`` 22,399, ``u_ctrl`` 13,640, ``u_vrf_ctrl`` 8,996, ``u_dec`` 2,121.

Units at Sensor-Hub on the RTL of the run above (``make synth CONFIG=sensor_hub
SYN_TOP=<unit>``, one reserved core; "inside pip_top" is the run above): ``pip_vrf_slice``
9,863 cells, 308 flops and 8 fakeregfile_32x46 (22,399 cells inside pip_top; the RAM wrapper's
rule, common-cells specification, "Flop or macro"); ``pip_wb`` 31,015 cells, 4,847 flops and 8
macros (44,655);
``pip_cluster_lane`` 86,558 cells, 5,400 flops (112,026 alone before the changes of the cluster
specification's "Area of the lane"; worst -91 ps, ``i_s_sel`` into ``u_imul``, register to
register +455 ps); ``pip_perm`` 84,827 cells, 9,575 flops with its register bank clock gates
(94,714 inside pip_top; register to register +372 ps, worst -48 ps from ``i_hz_ok`` to
``o_hz_nxt``, port to port under the unit's 40% budgets). Not run: ``pip_seq`` with its clock
gates, ``pip_lsu`` with index chaining and strided and indexed segments, Edge-DSP.

Sensor-Hub ``pip_top`` after the permute, sequencer, host interface, scheduler and segment
changes (``make synth CONFIG=sensor_hub``, hierarchical, on an RTL that still held the later
withdrawn lane-select change of ``pip_cluster_lane``; Yosys 61 minutes, 2.5 GB peak, on 8 cores
shared with test runs): 776,868 cells, 82,839 flops, 99,208 um^2; slow corner
worst -366 ps (TNS -82,076 ps), every failing path inside ``pip_lsu``, the worst register to
register from ``u_fe`` ``rs_ptr_r`` to the check walk's ``u_chk.u_eag`` ``st_r`` (the segment
page-boundary wait); in to register +214 ps, register to out +477 ps, in to out +160 ps; fast
corner +256 ps, hold -12 ps before clock-tree synthesis. Per unit: ``u_perm`` 95,893 cells
(159,631 before), ``u_cluster_lane`` 112,543 and 112,117, ``u_wb`` 44,594, ``u_seq_a2`` 33,092,
``u_seq_a1`` 27,975, ``u_hif`` 27,298, ``u_ctrl`` 13,592, ``u_vrf_ctrl`` 9,068, ``u_dec``
2,121.

The run before those area changes (49 minutes wall, Yosys 46 minutes and 2.3 GB peak, on 8
cores shared with a test run):

============ ======== ======= ======== ======= ======= ======= ======= ======= ========
config       cells    flops   area     WC      BC      WC      WC      WC      WC
                              um^2     worst   worst   reg-reg in-reg  reg-out in-out
============ ======== ======= ======== ======= ======= ======= ======= ======= ========
Sensor-Hub   801,254  82,375  102,873  -436    257     -436    140     470     162
============ ======== ======= ======== ======= ======= ======= ======= ======= ========

WC TNS -140,546 ps; hold before CTS +24 ps (WC) and -12 ps (BC). The failing paths are all
register to register inside ``pip_perm``: from a register of the FP reduction engine
(``u_perm/u_fred``) into the first stage of its adder-only ``pip_fma`` instances (``u_add.u_core64``
``sh1_r``, ``e_top1_r``): the engine drives the next level's requests straight from the results
so that a level costs 5 cycles, which puts its operand selection in front of the FMA's own first
stage. The other classes pass. Cells per unit instance (kept hierarchy; the hierarchical netlist
is larger than a flat one, which optimizes across module boundaries: the flat run of the issue
gave 651,440 cells on the RTL before those area changes):

================================ ======== ======= ========
instance                         cells    flops   um^2
================================ ======== ======= ========
u_perm                           159,631  11,962  20,242
u_lsu                            118,826  16,197  15,621
g_lane[i].u_lane.u_cluster_lane  112,043   5,835  13,833  (x2)
u_wb                              44,408   7,997   6,421
u_cluster_top.u_seq_a2            38,051   6,570   5,234
u_cluster_top.u_seq_a1            36,139   6,175   4,963
u_seq_a0                          35,212   5,839   4,750
u_hif                             31,016   4,168   3,874
g_lane[i].u_lane.u_vrf_slice      22,416   2,892   2,814  (x2)
u_ctrl                            13,513   2,506   2,038
g_lane[i].u_lane.u_valu_lane      11,118     349   1,194  (x2)
u_vrf_ctrl                         9,058     466   1,025
u_sched (issue, sb, six hz)       18,083   1,372   2,186
u_cluster_top.u_sport              3,340     774     513
u_dec                              2,095     185     256
================================ ======== ======= ========

In ``pip_cluster_lane``: ``u_imul`` 37,107 cells, ``u_fma.u_core64`` 33,052, ``u_fma.u_core32``
9,997, the divider 17,504, the FP miscellaneous unit 10,254.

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
   leaves the path. Since then the grant stage is built (``VRF_RD_LAT`` = 3: rows and read
   enables go to the slices from flops) and ``pip_vrf_arb`` orders requesters without the age
   subtract; the grant ``o_rgnt`` is still combinational from ``i_rreq`` (a port-to-port path
   of the unit, 350 ps under the unit-level SDC). Sensor-Hub on that RTL (``flock
   /tmp/pip-synth.lock make synth CONFIG=sensor_hub SYN_TOP=pip_vrf_ctrl``): 8,972 cells (1,574
   in ``u_arb``), 466 flops; worst -175 ps at the slow corner, TNS -10,652 ps, every failing
   path request to grant (``i_rreq`` -> ``o_rgnt``, and ``i_sb_head`` -> ``o_rgnt`` -162 ps);
   input to register +417 ps (``i_rreq`` -> the registered row ``o_slc_raddr``: the -409 ps
   path above is gone), register to output +392 ps, register to register +974 ps; fast corner
   +97 ps, hold +1 ps. The grant is below the unit's port budget. Inside pip_top it runs from
   the requesters' request registers through the arbiter into their queue logic (judged
   there, not measured). A registered grant needs the requesters (the sequencers' operand
   streams, the permute unit, the LSU) to present their next request a cycle ahead, as the
   sequencers' hazard requests now do; not built.
3. ``pip_sched``: ``i_hz_req`` -> ``o_hz_ok``, -267 ps as a unit (BC +53 ps), six endpoints.
   The RAW/WAR/WAW compares of one request against the eight scoreboard entries and their
   reduction take 617 ps; ``o_hz_req`` leaves a register in ``pip_seq_ctrl`` and ``i_hz_ok``
   is used in the same cycle there, so inside pip_top the path is register, scheduler,
   sequencer issue logic, register. It is judged in pip_top; if it fails there, compute the
   per-entry compares against the next micro-op's words one cycle ahead (they depend on
   registers only) and keep only the final AND in the hazard cycle.
   Sensor-Hub, the RTL unchanged (``flock /tmp/pip-synth.lock make synth CONFIG=sensor_hub
   SYN_TOP=pip_sched``): 16,878 cells, 1,290 flops, worst -221 ps (``i_hz_req`` ->
   ``o_hz_ok``, port to port; TNS -1,047 ps), input to register +521 ps, register to output
   +483 ps, register to register +1,290 ps; fast corner +64 ps.
   The look-ahead answer is now built for the three arithmetic ports (:doc:`sched`,
   "Same-cycle and look-ahead ports"): the sequencers present the next cycle's request and the
   scheduler registers the answer. Sensor-Hub, the same command on that RTL (commit of the
   change): 20,162 cells, 1,384 flops; worst -145 ps, TNS -386 ps, only on the three
   same-cycle ports (PERM, LSU load, LSU store: ``i_hz_req`` -> ``o_hz_ok`` -145, -145 and
   -96 ps); input to register +127 ps (``i_wprog`` -> a look-ahead answer register), register
   to output +543 ps, register to register +1,059 ps; fast corner +115 ps, hold +2 ps. The
   arithmetic ports meet the port budgets; PERM and the LSU need look-ahead requests of their
   own (``pip_perm_step``, ``pip_lsu_ld``, ``pip_lsu_st``) before the unit does.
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
   the IB entry into arrays below 4,096 bits. Both are now per-entry registers; ``pip_wb``
   synthesizes at Edge-DSP with the flow's limit (first units table).
9. Size (Edge-DSP): ``pip_wb`` has 161,751 cells and 29,976 flops, most of them in the five
   result queues (8 and 10 entries of about 660 bits); ``pip_perm`` 138,761, of which its
   private ``pip_fma`` and ``pip_fpmisc`` are about 44,000; ``pip_seq`` 63,360 per channel
   (earlier RTL); ``pip_vrf_slice`` 34,745 per lane (earlier RTL). Sensor-Hub pip_top had
   213,678 cells before the shared cluster and the permute unit: far above the 40,000 cells per
   partition that ``make pnr`` is to route (see "Cell counts and Sensor-Hub partitions").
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
    ``pip_hif`` alone on the current RTL: ``i_flush_tag`` -> ``u_ctrl.o_resol`` +261 ps,
    ``i_commit_valid`` -> ``u_ctrl.o_resol`` +317 ps (host ports, so the same budget inside
    pip_top), worst input ``i_decd_tag`` -> ``u_ctrl.o_resol`` +219 ps (a register of
    ``pip_dec`` inside pip_top); register to register +890 ps (``u_ctrl.o_commit`` ->
    ``u_ctrl.o_resol``).

11. ``pip_wb``, the stage before the VRF write, as it was before the merge moved to the queue
    push (queue head, age arbitration of the write
    channel, one-hot select of the merged head, SECDED encode into ``wst_code_r``): +969 ps
    register to register (``u_resq.o_head`` -> ``wst_code_r``, 967 ps of logic in 22
    levels). From ``i_sb_head`` it is +281 ps as a unit; ``i_sb_head`` is a flop output of
    ``pip_sched``, so inside pip_top it has about 800 ps more. The stage holds less than a
    64-bit add's worth of logic; no change.
12. ``pip_valu_lane`` stage 2 (rounding increment through the second partitioned adder, clip
    detect and pack of the narrowing clips, result select): +764 ps register to register
    (``s1_op_r`` -> ``rsp_r.data``, 1,186 ps from the clock in 24 levels). Stage 1 from
    ``i_req`` (operation decode, extension, partitioned add, overflow) is +74 ps as a unit;
    ``i_req`` is the register ``fu_req_r`` of ``pip_seq_align``, so about +870 ps inside
    pip_top. No change.
13. ``pip_perm``: +481 ps register to register, its tightest register path:
    ``u_rdq.dl_r`` (step fields in the read delay line) -> ``u_red.a_x_r`` (first stage
    of the integer reduction), 1,469 ps from the clock in 30 levels: the selection of the v0
    bits of the step's EG in ``pip_perm``, the active-element mask and the first accumulation
    step of ``pip_perm_red``. The same cone from ``i_v0`` fails as a unit (-108 ps, TNS
    -5,759 ps over the accumulator bits, input to register); ``i_v0`` is the flop copy
    ``v0_r`` of ``pip_vrf_ctrl``, so inside pip_top it has about +690 ps. If placement takes
    the register slack, select the v0 bits (a multiplexer of up to VLEN/4 inputs on the step's
    EG index ``vj`` and element width) one cycle earlier, from the delay line's previous stage,
    and carry them in the line, so that only the mask and the add remain in D0.
14. ``pip_ctrl``: ``u_regs.cpuif_addr`` -> ``o_apb_prdata``, +466 ps register to output: the
    APB read-data multiplexer from the registered address to the port; the APB ports are
    pip_top ports with the same budget, so this is the margin inside pip_top too.
    ``i_mbist_en`` -> ``o_lane_clk_en``, +294 ps port to port: one OR gate; inside pip_top the
    output drives the enable of each lane's ``pip_icg``, judged there.
15. ``pip_cluster_lane``: ``i_s_unit`` -> ``u_fpmisc.u_cvt0.s1_r``, -240 ps as a unit (the
    ten worst endpoints are in that converter's first stage), TNS -129,581 ps, input to
    register. The scalar request's unit select decodes into the select between the vector
    micro-op and lane 0's scalar request in front of every unit, with fanout over all operand
    bits, and then runs into the unit's first stage (``pip_fpmisc`` alone: +344 ps on the same
    stage). ``i_s_unit`` is the register ``slot_unit_r`` of ``pip_cluster_sport``, so inside
    pip_top the path has about +560 ps before placement; judged in pip_top. The select is now
    decoded in ``pip_cluster_sport`` into one registered valid per unit (``i_s_sel``), which
    drives its unit's request multiplexer directly. Measured at Sensor-Hub (``flock
    /tmp/pip-synth.lock make synth CONFIG=sensor_hub SYN_TOP=pip_cluster_lane``, slow corner,
    before placement): before the change 81,692 cells, 5,221 flops, worst -241 ps (``i_s_valid``
    -> ``u_fpmisc.u_cvt0.s1_r``), TNS -120,028 ps, register to register +255 ps; after it (with
    the four unit clock gates, see :doc:`ctrl`) 83,566 cells, 5,221 flops, worst -108 ps
    (``i_s_sel[0]`` -> ``u_fma.u_core64.rows1_r``, the multiplexer's fanout into the FMA's
    Booth rows), TNS -21,482 ps, register to register +344 ps; fast corner +548 ps. The
    remaining input-to-register path starts at the flop ``slot_sel_r`` inside pip_top, where
    the 800 ps input budget of the unit-level SDC is a clock-to-output delay and a wire, so it
    is judged there. A registered operand select in the lane was built and measured
    (the scalar port announcing each slot one cycle ahead per channel, the lane selecting the
    channel's operands with its own flop, ``i_s_sel`` only on the valid bits; ``flock
    /tmp/pip-synth.lock make synth CONFIG=sensor_hub SYN_TOP=pip_cluster_lane``): 112,114
    cells (hierarchical), 5,837 flops, worst -151 ps, TNS -55,956 ps, input to register, from
    ``i_s_req`` (one request field bit) through the multiplexer into the multiplier's first
    stage ``u_imul.s1_rows_r``; register to register +410 ps (the new select flop into the
    same stage). The run kept the unit modules apart (``SYNTH_HIERARCHICAL``, now the default),
    unlike the -108 ps run, so the two do not compare exactly; the change did not meet the
    budget either way and was withdrawn: the RTL is the one measured at -108 ps. The failing
    cone is the units' first stages behind an input: the fix
    belongs in ``pip_imul`` and ``pip_fma`` (less logic in stage 1) or in a registered request
    boundary, not in the lane's multiplexer.
    Register to register: +292 ps, ``u_div.u_round.r1_r`` ->
    ``r2_r`` (stage 2 of ``pip_div_round``: the subnormal right shift with its sticky bit and
    the integer negation, 1,657 ps from the clock in 26 levels), the tightest register path of
    the units run here; if placement takes it, the clamp of the shift amount (``r2_sh``) can
    move into stage 1, beside the exponent.

pip_perm at Sensor-Hub
----------------------

``flock /tmp/pip-synth.lock make synth CONFIG=sensor_hub SYN_TOP=pip_perm BUILD=build-syn``,
post-synthesis, 2,000 ps, on two states of the RTL:

=============================== ======= ======= ======= ======= ======= ======= =======
RTL                             cells   flops   WC      BC      WC      WC      BC
                                                worst   worst   reg-reg in-reg  hold
=============================== ======= ======= ======= ======= ======= ======= =======
before: element-order FP         83,692   8,389      23     618     650      23     -12
reductions on one private
``pip_fma`` and ``pip_fpmisc``,
8 result credits
after: tree-ordered FP          101,565  11,161      -8     603     461      -8     -12
reductions (NLANES adder-only
``pip_fma``,
``pip_perm_fcmp``), 12
credits, v0 bits a cycle
early, vcompress packed count
=============================== ======= ======= ======= ======= ======= ======= =======

Before, the worst paths were ``i_v0`` -> ``u_red.a_x_r`` (input to register, +23 ps at WC: the
v0 bit select of the step's EG, the active mask and the first accumulation step in one cycle)
and ``u_rdq.dl_r`` -> ``u_red.a_x_r`` (+650 ps register to register). After (the RTL before
the ordered-sum pop change, which adds a few control flops), ``i_v0`` no longer appears among
the worst paths; the worst is ``i_rrsp`` -> ``u_mask.c_pc_r`` (-8 ps input to register at WC,
TNS -8 ps: the VRF read data through vcpop's per-lane population count), judged in pip_top,
where ``i_rrsp`` leaves the VRF's correction register; the worst register path is the FP
engine's row selection into a comparator (+461 ps, ``u_fred`` -> ``u_fred.gen_unit[0].u_cmp``).
The unit grew by 17,873 cells and 2,772 flops: the two adder-only ``pip_fma`` instances and
the comparators replace one ``pip_fma`` and one ``pip_fpmisc``, and the FP source buffer (6
entries) and the partials (3 levels of DLEN bits) are new; the multiplier arrays of the
adder-only instances were not measured on their own (no per-instance report was run).
Edge-DSP was not synthesized.

pip_lsu front end at Sensor-Hub
-------------------------------

Read from the reports of ``make synth CONFIG=sensor_hub`` (pip_top, hierarchical; section
"Results"): the ten worst paths (-366 to -223 ps at WC) all start at a LIQ pointer of
``pip_lsu_fe``. ``rs_ptr_r[1]`` drives a chain of 30 buffers of fanout 10 (1,727 ps from the
clock) before the selection of the LIQ entry at the resolution pointer, then the resolution
decision (``u_fe`` is left at 1,816 ps) into the check walk generator's state
(``u_chk.u_eag.st_r``, -366 ps: the start and ``i_first < i_end``) and the index reader's
``g1_r`` (-287 ps); ``sp_ptr_r[1]`` drives 29 buffers (1,722 ps) into the span adds and the LIQ's
span registers (-223 ps, most of the TNS). The flow's ABC buffers a net of many sinks as a chain
of fanout-10 buffers with the least critical sinks at its far end, and in hierarchical synthesis
each module is mapped alone, so sinks that leave the module look uncritical: a register that
selects a whole LIQ entry (about 250 bits) costs about 1.7 ns before any logic. The unit run of
the known issues (``pip_lsu`` alone, -408 ps) adds the kill: ``i_kill_tag`` through the kill
vector, the resolution decision and the page-boundary compare into the enable of ``u_fe``
``r1_base_r``.

The change (:doc:`lsu`, "Front end", "Check walk"): the span step works on its own copy of the
accepted snapshot (``pip_lsu_span``, no LIQ read); the resolution reads its entry through two
one-hot copies of the pointer's index, one for the decision fields (about 60 bits) and one for
the wide fields that are only registered (base, stride, first page, about 180 bits), so no
register drives the selection of a whole entry; a kill reaches only valid and state flops (R1
loads with a registered enable, the LIQ writes the offered snapshot into its free tail slot with
a registered enable); ``r1_base_r`` loads a two-input multiplexer and the page boundary (+4096)
is formed in the output stage; the page-boundary element is formed in three registered steps
(``pip_lsu_pgb``); the check walk's parameters and start, and the index reader's start, are
registered (element resolutions one cycle later). The LIQ's ordering row reads the checked
entry through the front end's one-hot select. Latency: unchanged for span accesses except one
over two pages with a page fault (three cycles more); one cycle more for element accesses.

Measurement of the change: ``taskset -c 0-5 env TMPDIR=/tmp flock /tmp/pip-synth.lock make
synth CONFIG=sensor_hub SYN_TOP=pip_lsu`` was queued at 21:31 UTC behind the machine's Edge-DSP
pip_top run, which still held the lock when this was written; no figure of the changed RTL
exists yet, and the slack figures above are those of the RTL before the change.

Sequencer and host interface storage
------------------------------------

The sequencer's result-stage mask placement without shifters, the micro-op queue with one v0
bit per element, the metadata queue sized to its response loop (``FU_LAT + 1`` entries, RAM
body with its read register as the head), the result modes built per channel (:doc:`seq`,
"Result stage and byte enables" and "Queue storage"), and the host interface's decode feed
from a dispatch register (:doc:`hif`, "Decode feed").

``pip_seq`` (ARITH0, its default parameters) through the flow, ``TMPDIR=/tmp flock
/tmp/pip-synth.lock make synth CONFIG=sensor_hub SYN_TOP=pip_seq`` in a copy of the committed
tree (post-synthesis, 2,000 ps, slow corner WC, fast corner BC); "before" is the row of the
table "Writeback and sequencer storage":

============== ======= ======= ========= ======= ======= ======= =======
RTL            cells   flops   area um^2 WC      BC      WC      WC
                                         worst   worst   reg-reg in-reg
============== ======= ======= ========= ======= ======= ======= =======
before          34,239   5,693 --            645     901   1,142     645
after           30,565   5,204 4,228         526     845     923     526
============== ======= ======= ========= ======= ======= ======= =======

TNS 0 at both corners, hold +51 ps (WC) and +1 ps (BC) before clock-tree synthesis. The worst
path is input to register: ``i_fu_rsp`` (the response valid) -> the metadata queue's ready ->
the alignment fire -> the enables of the vd data queue's entries (+526 ps with the SDC's 800 ps
input budget; in pip_top the response valid leaves a functional unit's output register, so
the path has about 700 ps more there). The worst register path runs from the micro-op queue
through the fire into the same enables (+923 ps). Sub-module counts of this run: ``u_ctrl``
8,385 cells (1,536 flops), ``u_res`` 4,926 (429), ``u_align`` 2,501 (315, of which
``pip_seq_elem`` 193 cells), the rest (operand streams, metadata queue, credit counter) 14,753
(2,924). ARITH1 and ARITH2 were not run through the flow (``SYN_TOP`` takes the default
parameters); ``pip_hif`` was queued for the slot and had not run when this was written.

The generic-gate estimate below covers all three channels and ``pip_hif``; it is not the flow:
``yosys`` with ``read_slang -D SYNTHESIS -f
rtl/sensor_hub.f --top <unit> [-G CH=<n>]``, ``synth -flatten``, ``stat`` (no Liberty file,
no ABC mapping to the kit), on the RTL before (the commit of the pip_top figures above) and
after. They compare the two versions with each other only; the flow's cell counts are about
1.8 (``pip_seq``) and 2.3 (``pip_hif``) times these (CH 0 after: 30,565 in the flow, 17,063
generic).

===================== ================= ================= ===================
unit (Sensor-Hub)     generic cells     flops             change
                      before / after    before / after
===================== ================= ================= ===================
pip_seq CH 0 (ARITH0) 19,208 / 17,063   5,693 / 5,171     -11.2%
pip_seq CH 1 (ARITH1) 19,609 / 13,619   5,930 / 5,079     -30.5%
pip_seq CH 2 (ARITH2) 20,557 / 17,805   6,451 / 5,842     -13.4%
pip_hif               13,602 / 11,468   4,168 / 4,505     -15.7%
===================== ================= ================= ===================

The flop counts before equal the flow's (``pip_seq`` CH 0 5,693, ``pip_hif`` 4,168, the table
"Writeback and sequencer storage" and the LSU and host interface table above). ``pip_hif`` has
337 more flops (the 256-bit dispatch register and the 80-bit delay line) and 2,134 fewer gates
(the 256-bit read multiplexer over the entries is gone). ARITH1 loses most because its result
stage is NORM only. No timing of ``pip_hif`` was measured on this RTL.

Cell counts and Sensor-Hub partitions
-------------------------------------

The requirements let ``make pnr`` take Sensor-Hub whole or in partitions of at most 40,000
cells. Whole, it is far above that (earlier RTL: 213,678 cells before the shared cluster and the
permute unit). Cells per unit (post-synthesis, ``make synth SYN_TOP=<unit>`` at each
configuration):

================== ============ ============ ================================================
unit               Edge-DSP     Sensor-Hub   instances in Sensor-Hub pip_top
================== ============ ============ ================================================
pip_fma            ~34,000 e    = Edge-DSP   2 (one per lane) + 2 adder-only in pip_perm_fred
pip_imul           ~24,000 e    = Edge-DSP   2
pip_div            ~16,500 e    = Edge-DSP   2
pip_fpmisc         ~10,000 e    = Edge-DSP   2
pip_cluster_lane    81,746      = Edge-DSP   2 (the four units above and their glue)
pip_valu_lane       10,665      = Edge-DSP   2
pip_vrf_slice       34,745 e     22,383      2 (half the rows of Edge-DSP)
pip_seq (CH 0)      60,686       30,565      3 (ARITH0, 1, 2: three parameter sets; 34,239
                                             before the sequencer storage changes, 37,540
                                             before the queue sizing)
pip_wb              80,776       45,085      1 (7,997 flops; 73,862 and 17,157 before)
pip_perm           138,761 e    101,565      1 (see "pip_perm at Sensor-Hub")
pip_lsu            128,559 e    114,357      1 (read data buffer in flops, no macro; 116,848
                                             before the port registers)
pip_hif             60,415       30,801      1 (IB of 8 entries instead of 16)
pip_sched           18,410 e     20,162      1 (16,878 before the look-ahead ports)
pip_vrf_ctrl        16,861 e      8,972      1
pip_ctrl            12,681      not run      1
pip_dec              1,975      = Edge-DSP   1
================== ============ ============ ================================================

"e": the earlier RTL of the second units table. "= Edge-DSP": the unit's datapath is one 64-bit
lane or one instruction and has no parameter that differs between the configurations, so its
netlist is the same. Sensor-Hub counts were measured with
``make synth CONFIG=sensor_hub SYN_TOP=<unit>`` where given; the measured
configuration-dependent units come to 46% (``pip_wb``) to 64% (``pip_vrf_slice``) of their
Edge-DSP counts; ``pip_lsu`` has grown since its Edge-DSP run (strided and indexed paths)
and has 116,848 cells at Sensor-Hub. With the units not measured at Sensor-Hub taken at about
half their Edge-DSP counts, Sensor-Hub pip_top comes to about 700,000 cells (the two cluster
lanes alone 163,000, the LSU 117,000): at least 18 partitions of 40,000 cells.

Proposal (feasible with the stock flow, not built): the flow's hierarchical mode (``BLOCKS`` in
the configuration's ``config.mk``, with one ``syn/sensor_hub/<block>/config.mk`` per block, or a
shared ``block.mk``) hardens each block module on its own through route and abstract (LEF and
Liberty timing models), and places the blocks as macros in pip_top, which keeps the rest as
glue. A block is one module with one parameter set; several instances of it share one
hardened macro. Every block and the remaining glue must stay at or below 40,000 cells:

- Leaf blocks of the lanes: ``pip_fma`` (3 instances), ``pip_imul``, ``pip_div``,
  ``pip_fpmisc`` (3), ``pip_valu_lane`` (2 each; all configuration-independent) and
  ``pip_vrf_slice`` (2). This splits ``pip_cluster_lane``, which is above 40,000 cells
  alone; ``pip_lane`` and ``pip_cluster_lane`` become glue (the ICG, the response delay
  registers and the multiplexers of lane 0's scalar requests).
- One block per control unit below 40,000 cells at Sensor-Hub: ``pip_hif``, ``pip_sched``,
  ``pip_vrf_ctrl``, ``pip_ctrl``, with ``pip_dec`` in the glue.
- ``pip_seq``: one block per channel; the three instances differ in parameters, so each needs
  its own wrapper module (one per channel) to be hardened as a separate block. ARITH0 has
  37,540 cells at Sensor-Hub, close to the limit; a channel above it gets its operand queues
  (``pip_seq_opq``) as blocks.
- ``pip_wb`` (73,862 cells at Sensor-Hub): its five result queues (``pip_wb_resq``, one
  parameter set per queue depth: two block types) as blocks, the allocation, merge and
  encode and ``pip_wb_retire`` in the glue or one more block.
- ``pip_perm`` (138,761 at Edge-DSP, about 95,000 without its private ``pip_fma`` and
  ``pip_fpmisc``; not measured at Sensor-Hub): with those two taken out as blocks, its
  datapaths (``pip_perm_gather``, ``pip_perm_slide``, ``pip_perm_mask``, ``pip_perm_red``) as
  blocks where the rest stays above 40,000. ``pip_lsu`` (116,848 cells at Sensor-Hub): its
  front end, load path and store path (``pip_lsu_fe``, ``pip_lsu_ldp``, ``pip_lsu_stp``) and
  its load issue queue (``pip_lsu_liq``) as blocks, split further where one stays above
  40,000 (not measured).

Conditions before it can run: (1) a per-block SDC whose input and output budgets add up to at
most one period across every block boundary (the common 40%/40% SDC gives two blocks 1,200 ps
each on a path that has 2,000 ps in all); (2) the port-to-port paths that fail as units today
(findings 1, 2 and 3) registered first, because a path that crosses a block boundary twice
inside one cycle cannot be budgeted; (3) the wrapper modules named above; (4) time: at about an
hour per 30,000 cells routed, the more than 20 distinct blocks and the glue take about a day of
sequential layout on one machine, far outside CI. Edge-DSP is only to be synthesized and timed
(``make synth``), not laid out.

Block budget
------------

``syn/block.sdc`` is the per-block SDC of condition (1) above, used by ``make pnr
SYN_TOP=<block>`` for a block laid out on its own (``PIP_SDC=block.sdc`` in the flow; ``make
synth`` keeps ``syn/pip_top.sdc``). A block of the partition has a registered interface: its
outputs leave registers, its inputs end in registers, and no path runs from an input port to
an output port. A path between two blocks then crosses one boundary, and the period is split
once per crossing:

=================================================== ============ ==============================
segment                                             budget       SDC
=================================================== ============ ==============================
driving block: register to its output port          600 ps       output delay 1,400 ps
route between the two blocks in pip_top             150 ps       (pip_top's glue)
receiving block: input port to its register         1,250 ps     input delay 750 ps
=================================================== ============ ==============================

The two blocks' budgets add up to 1,850 ps, within the 2,000 ps period, for any two blocks that
meet, and each block is timed with the same 50 ps uncertainty as pip_top. A port-to-port path
through a block would get 2,000 - 750 - 1,400 = -150 ps and fails: a block with one (the MBIST
read data of ``pip_vrf_slice``, the arbitration and hazard answers of findings 2 and 3) is laid
out only once that path is registered. The split follows the synthesized units: the worst
register-to-output path of the units above is about 530 ps before placement (``pip_hif``, +620
ps under the 800 ps output delay of ``pip_top.sdc``), and their input-to-register paths need up
to about 1,080 ps (``pip_valu_lane``, +74 ps under the 800 ps input delay). A block that holds
pip_top ports (``pip_hif`` on the host side, ``pip_lsu`` on AXI) keeps ``pip_top.sdc``'s 800 ps
input delay on those ports, 50 ps stricter than the block budget; no such block has been laid
out. The minimum delays (hold) of ``syn/block.sdc`` are those of ``pip_top.sdc``, 20 ps at the
inputs and -30 ps at the outputs; the block-to-block case behind them is in section "Hold at
the ports".

Hold at the ports
-----------------

Both SDCs give every input (the clock excepted; the synchronous reset is timed as data) and
every output a minimum delay beside the maximum one. Without it the maximum delay is also the
minimum, so a hold check from an input assumed the input to change 800 ps (750 ps under
``syn/block.sdc``) after the edge and no port path could fail hold.

====== ========= ==============================================================================
port   minimum   reason
====== ========= ==============================================================================
input  20 ps     the driving flop (the host's, on the shared clock) changes its output one
                 clock-to-output after the edge at the earliest; 20 ps is below the fastest
                 clock-to-Q of the kit's flops at the fast corner; no route delay outside the
                 block is credited
output -30 ps    the receiving flop needs its data held for its hold time after the edge, so the
                 minimum output delay is minus that hold: 30 ps, more than the largest D hold of
                 the kit's flops at either corner; no delay outside the block is credited
====== ========= ==============================================================================

The figures come from the sequential Liberty files of the kit's logic libraries, read where they
lie (``$FLOW_HOME/platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_<VT>_<FF|SS>_nldm_220123.lib``):
for each rising-edge flop (``DFFH*``, ``SDFH*``, ``DFFASRH*``) the smallest entry of the clock
to Q tables (``cell_rise``, ``cell_fall`` of the ``rising_edge`` arcs) at the lightest load of
the tables (0.72 fF) and a clock slew of 5 ps and 20 ps (the SDC's clock transition), and the
largest entry of the D pin's ``hold_rising`` tables (rise and fall constraint) at a 20 ps
clock slew and data slews of 5 to 80 ps:

======= ======== ================================== ===========================================
VT      corner   fastest clock to Q (ps),           largest D hold (ps)
                 5 / 20 ps clock slew
======= ======== ================================== ===========================================
RVT     fast     32.2 / 36.5 (DFFHQNx1, QN falling) 14.5 (DFFHQNx3)
LVT     fast     26.0 / 28.9 (DFFHQNx1)             13.1 (DFFASRHQNx1)
SLVT    fast     22.3 / 24.4 (DFFHQNx1)             18.5 (DFFASRHQNx1)
RVT     slow     67.7 / 73.3 (SDFHx4)               25.2 (DFFHQNx3)
LVT     slow     50.1 / 54.3 (DFFHQNx1)             20.8 (DFFHQNx3)
SLVT    slow     39.4 / 42.6 (DFFHQNx1)             26.6 (DFFASRHQNx1)
======= ======== ================================== ===========================================

The flow maps to RVT; the host may use any of the logic VTs, so the input figure lies below the
fastest of them (SLVT at the fast corner) and the output figure above the largest hold of them
(SLVT at the slow corner); one figure serves both corners, as each SDC is read at both. The
clock uncertainty of 50 ps applies to hold as well, so a port path meets hold when
20 ps + its shortest path reaches the capturing flop's hold + 50 ps (input), and when its
launching flop's clock to Q + its shortest path reaches 30 + 50 ps (output).

Block to block (``syn/block.sdc``): the minimum input delay of a block is the driving block's
minimum clock-to-output plus the minimum route. The driving block's output leaves a register
(RVT, at least 32.2 ps at the fast corner) and the route is taken as zero (abutting blocks), so
at least 32.2 ps; the SDC uses the 20 ps of ``pip_top.sdc``, which also holds for a block that
carries host or AXI ports. The minimum output delay is minus the receiving register's hold, with
the receiving block's path from its port and the route taken as zero: -30 ps. Each block then
meets hold at its ports on its own, whichever block it meets. The partition plan's assembled
layout is not used: no hierarchical block configuration exists and no assembly of laid-out
blocks was made (sections "Cell counts and Sensor-Hub partitions" and "First partition layout:
pip_div"), so no hold path between two blocks has been timed in an assembly; the budget above is
all that covers them.

Ideal and propagated clocks. The port delays are relative to the ideal clock edge at the port.
Before clock-tree synthesis every flop is clocked at that edge too. In ``make pnr``'s check
(propagated clocks) the block's flops are clocked one clock-tree insertion delay later while the
port delays stay at the ideal edge, so an input path must also cover the insertion delay
(pessimistic: the host's flops have an insertion delay of their own) and an output path gains it
(optimistic by as much as the host's insertion delay exceeds the block's). The integrator's
constraints, which time the host and the block on one clock tree, replace both with the real
clock arrivals.

Post-synthesis hold, Sensor-Hub, units as their own tops under ``syn/pip_top.sdc`` (``make synth
CONFIG=sensor_hub SYN_TOP=<unit>`` with ``NUM_CORES=2`` in the environment, on the RTL of this
branch, ideal clocks, no placement): worst hold slack (ps) per path class, with the worst path of
the port classes.

========================= ========== ====== ====== ====== ====== ==========================
unit (cells)              corner     reg-   in-    reg-   in-    worst port paths
                                     reg    reg    out    out
========================= ========== ====== ====== ====== ====== ==========================
``pip_vrf_slice``         WC         +54    -35    +19    +40    in-reg ``i_re[2]`` ->
(9,863, 8 macros)                                                ``rd_chk_r[2]``
\                         BC         +3     -57    -29    -11    in-reg ``i_wdata[0]`` ->
                                                                 macro ``wdata_in[0]``;
                                                                 reg-out ``o_ecc_double[0]``;
                                                                 in-out ``i_rq_bank[25]`` ->
                                                                 ``o_rq_data[771]``
``pip_wb``                WC         +49    -29    +19    --     in-reg ``i_res[805]`` ->
(31,015, 8 macros)                                               macro ``wdata_in[0]``
\                         BC         0      -57    -29    --     the same; reg-out
                                                                 ``u_retire`` ``o_cpl_valid``
``pip_div``               WC         +24    -55    +19    --     in-reg ``i_sreq[157]`` ->
(15,379, 10 clock gates)                                         ``u_seq`` ``s_a_r[0]``
\                         BC         -12    -42    -29    --     the same; reg-out
                                                                 ``u_seq`` ``s_flags_r[0]``
``pip_dec``               WC         +50    -10    +19    --     in-reg ``i_disp[247]``
(2,174)                                                          into the first stage
\                         BC         +1     -21    -29    --     the same; reg-out
                                                                 ``o_valid``
========================= ========== ====== ====== ====== ====== ==========================

What the timing script reports: per corner, besides the worst hold slack and the hold TNS, the
line ``hold by class: reg-reg, in-reg, reg-out, in-out`` and the worst hold path of each class
with its start and end point (``worst <class> hold path slack``); the three worst hold paths of
each class are written to ``synth_timing_{WC,BC}_hold.rpt``. Every port class now has negative
hold slack before placement at the fast corner, and the register paths keep what they had (the
minimum delays touch only paths from or to a port).

Before the minimum delays the same ``pip_vrf_slice`` netlist had a worst hold slack of +54 ps
(WC) and +3 ps (BC), all of it register to register; the register-to-register column above is
unchanged, as it must be. Hold TNS (all classes): ``pip_vrf_slice`` -8,678 ps (WC) and
-22,452 ps (BC), ``pip_wb`` -5,487 and -45,754 ps, ``pip_div`` -16,016 and -17,940 ps,
``pip_dec`` -131 and -3,220 ps. Run
times (``/usr/bin/time``, the whole target, on the shared machine at a load of about 20): 107 s
and 337 MB (``pip_vrf_slice``), 121 s and 471 MB (``pip_wb``), 60 s and 360 MB (``pip_div``),
66 s and 298 MB (``pip_dec``). The netlists are those of the runs without minimum delays, byte
for byte (``pip_vrf_slice``, ``pip_dec`` compared): the minimum delays change the timing, not
the mapping.

What the failing port paths are. A path from an input to a register through little logic
fails by the capturing pin's hold plus the 50 ps uncertainty, less the 20 ps input delay and
its own logic delay: the flops' D hold is about 11 ps at the fast corner (``pip_dec``
``i_disp[247]``, -21 ps), the macros' 50 ps (the kit's single-corner Liberty, read at both
corners), so an input that enters a macro through one gate fails by about 57 ps (``pip_wb``,
``pip_vrf_slice``). Every register that drives an output directly fails by about 29 ps at the
fast corner: its clock to Q into the port's 2 fF (DFFHQx4, 51 ps) against the 30 ps hold plus
50 ps uncertainty. Input-to-output paths with three or four gates fail by about 11 ps. The one
register-to-register failure (``pip_div``, -12 ps at BC, a register of ``u_unpack`` straight
into one of ``u_rec``) is not a port path; the minimum delays do not touch it. These are the
paths the flow's hold repair after clock-tree synthesis buffers (``repair_timing`` to
``HOLD_SLACK_MARGIN``, 20 ps); none has been laid out, so no repaired figure exists.
A path from an input to a clock-gate enable counts as input to register (the clock gates'
``ENA`` and ``SE`` pins are endpoints of that class); ``pip_div``'s worst, ``i_req[233]`` into
a gate's ``ENA``, was -18 ps at BC in the run before that grouping, where it counted as register
to register, within the class's -42 ps.

First partition layout: pip_div
-------------------------------

The calibration of the partition plan: one block of the proposal laid out with the block budget
(``TMPDIR=/tmp taskset -c 7 flock /tmp/pip-synth.lock make pnr CONFIG=sensor_hub
SYN_TOP=pip_div PNR_SMOKE=0``, one core, started 02:10 UTC). ``pip_div`` was chosen because its
interface is registered (every output is a flop or the inverse of one, ``o_sreq_ready =
!s_busy_r``; every input ends in a register, no port-to-port path; +524 ps input to register
before placement under the 800 ps input delay of ``pip_top.sdc``, earlier RTL), it is a leaf
block of the proposal that serves both lanes with one layout, it does not depend on the
configuration, and at 17,612 cells it fits the layout window of the machine's lock with margin
(``pip_hif``, 27,298 cells in pip_top and also registered, would have taken about the whole
window at the flow's rate of about 30,000 cells an hour).

The run did not reach the routed-design check: detailed route was stopped at 03:06 UTC, in its
first iteration (70% of the design routed, 1,981 violations open, 4.1 GB), to keep the end of
the lock window at 03:20; so there is no routed netlist, no DRC count, no routed timing, the
check's final line was not printed, and the smoke step was not run (``PNR_SMOKE=0`` would have
failed the target in any case). Figures of the stages that completed (the flow's logs, one
core, wall time and peak memory of each step):

=============================== ========== ======== ==========================================
stage                           wall       memory   result
=============================== ========== ======== ==========================================
synthesis (yosys, 1_2)          67 s       191 MB   17,612 cells, 2,126 um^2
floorplan (2_1 to 2_4)          62 s       386 MB   core utilization 40% (``CORE_UTILIZATION``)
placement (3_1 to 3_5)          290 s      601 MB   2,066 um^2, 39% utilization
clock tree (4_1)                183 s      481 MB   1,905 hold buffers (1,233 endpoints),
                                                    2,259 um^2, 43%; setup +130 ps, TNS 0
global route (5_1)              704 s      746 MB   setup +141 ps, TNS 0 (slow corner, wire
                                                    parasitics estimated from the global route)
detailed route (5_2), stopped   2,010 s    4.1 GB   pin access about 660 s, then 70% of the
                                                    first iteration in 1,346 s, 1,981
                                                    violations open
=============================== ========== ======== ==========================================

What the rate means for the whole Sensor-Hub layout. Up to global route the block took 22
minutes; detailed route then spent 11 minutes on pin access and had routed 70% of its first
iteration after 22 more, so that iteration alone takes about 32 minutes and the block as a
whole, with the later iterations, fill and the check, at least 70 minutes on one core (the
reserved core 7, not shared; 3,340 s of the run were spent when it was stopped, 4.1 GB peak): at
most about 15,000 synthesized cells an hour, half the 30,000 of the tool notes. The whole-chip
netlist of that run has 778,409 cells, of which about 632,000 are distinct blocks to lay out
(the second lane's ``pip_cluster_lane``, ``pip_valu_lane`` and ``pip_vrf_slice``, 146,497 cells,
reuse the first lane's layouts). At this rate that is about 42 hours of sequential layout on one
core, about 10 times the 4-hour budget. The budget therefore needs about eleven blocks laid out
at a time (detailed route of this block peaked at 4.1 GB, so about 45 GB of memory, about twice
this machine's 24 GB) or the flow's threads (``NUM_CORES``) giving that speed-up; the top-level
assembly of the hardened blocks comes on top. On this machine (one core reserved for layout) the
whole-chip layout does not fit the budget.

What was run and what was not
-----------------------------

- Hold at the ports (section "Hold at the ports"): ``NUM_CORES=2 make synth CONFIG=sensor_hub
  SYN_TOP=<unit>`` for ``pip_vrf_slice``, ``pip_dec``, ``pip_div`` and ``pip_wb`` with the
  minimum delays and the per-class hold report, and ``pip_vrf_slice`` once before the minimum
  delays (same netlist). No layout was run, so no hold figure after clock-tree synthesis,
  hold repair or routing exists for the minimum delays; ``syn/pnr_check.tcl`` reports the
  worst hold slack of the routed design as a whole, not per class. ``syn/block.sdc`` with the
  minimum delays has not been run (it is read only by ``make pnr SYN_TOP=<block>``). No
  assembled layout of partitions exists, so no block-to-block hold path was timed.
- ``make synth SYN_TOP=<unit>`` (Edge-DSP) on the current RTL for every unit of the first
  units table, with the flow's default memory limit (``pip_wb`` now synthesizes without
  ``SYNTH_MEMORY_MAX_BITS``: its queues are per-entry registers). The RTL of the other units
  was changing while they ran; each figure is that of the RTL read at its start.
- On the earlier RTL: ``make synth SYN_TOP=<unit>`` for the units of the second table and
  the cluster's units, and ``make synth CONFIG=sensor_hub`` for pip_top (the pip_top table).
- ``make synth CONFIG=sensor_hub`` on the current RTL did not complete: the machine's
  out-of-memory killer stopped its yosys after 47 minutes (3.2 GB, still in the generic
  optimization before mapping) while other builds held the rest of the machine's 23 GB.
  A second run with ``SYNTH_HIERARCHICAL=1`` in the environment (the flow then keeps every
  module above 1,000 NAND2 equivalents as its own module, so its statistics give the cells of
  every unit as instantiated, and the netlist is still timed whole) was started once 7 GB of
  memory were free and had not finished mapping when these figures were written: no current
  Sensor-Hub pip_top figure exists.
- ``make synth CONFIG=edge_dsp`` (pip_top) on the current RTL was started and stopped after
  32 minutes, still in yosys's generic optimization, to leave memory and CPU to the Sensor-Hub
  run (8 cores at a load of about 30, 5 GB of memory free). An earlier attempt had not finished
  the flow's mapping after more than an hour. No Edge-DSP pip_top timing exists.
- ``make synth CONFIG=sensor_hub SYN_TOP=<unit>`` on the current RTL for the units with a
  Sensor-Hub count in the cell table; all passed setup at both corners (``pip_wb`` WC +252 ps,
  register to register +943 ps; ``pip_hif`` +314 ps, +996 ps; ``pip_vrf_slice`` +105 ps port to
  port on the MBIST read data, +1,172 ps; ``pip_seq`` with its default parameters (ARITH0)
  +679 ps, +1,183 ps). ``pip_lsu`` at Sensor-Hub: -244 ps at WC (TNS -30,413 ps) from
  ``i_commit_valid`` (the register ``commit_vld_r`` of ``pip_hif`` inside pip_top) into the
  AR and load issue state, +262 ps at BC, register to register +409 ps
  (``u_liq.snap_r`` -> ``u_liq.span_r``). The other Sensor-Hub units were not run.
- ``flock /tmp/pip-synth.lock make synth CONFIG=sensor_hub SYN_TOP=<unit> BUILD=build-syn``
  for ``pip_wb`` and ``pip_seq`` on the RTL before and after the result-queue and operand-stream
  sizing, and ``CONFIG=edge_dsp`` for both on the RTL after (the table "Writeback and sequencer
  storage").
- ``make pnr`` (Sensor-Hub pip_top) was not run: it needs the partitions above, which the flow
  settings do not define yet. The target and ``syn/pnr_check.tcl`` were exercised on
  ``make pnr SYN_TOP=pip_dec`` only (4,889 cells after layout, earlier RTL): no unrouted net, no
  router DRC violation, setup +409 ps (WC) and +822 ps (BC), hold +51 ps (WC) and -0.4 ps (BC,
  ``o_dec[42]`` to itself), so the check failed as it should. ``HOLD_SLACK_MARGIN`` was added
  after that run and has not been run yet.
- ``flock /tmp/pip-synth.lock make synth CONFIG=sensor_hub SYN_TOP=pip_seq`` on the RTL of
  the sequencer storage changes (section "Sequencer and host interface storage");
  ``SYN_TOP=pip_hif`` on the host interface's change was queued and did not run; Sensor-Hub
  pip_top was not synthesized again after these changes, so its 801,254 cells are those of the
  RTL before them.
- ``flock /tmp/pip-synth.lock make synth CONFIG=sensor_hub SYN_TOP=pip_lsu`` on the front-end
  change (section "pip_lsu front end at Sensor-Hub") was queued behind the Edge-DSP pip_top run
  and had not started when this was written.
- ``make smoke CONFIG=sensor_hub NETLIST=<netlist>`` with the project's macro models
  (:doc:`../test-plan`, "Netlist smoke test"; :doc:`common`, "Flop or macro") on the
  ``1_2_yosys.v`` netlists of ``make synth CONFIG=sensor_hub SYN_TOP=<unit>`` (section "Hold
  at the ports"):
  ``pip_dec`` (no macro) passes both smoke tests; ``pip_vrf_slice`` (8 fakeregfile_32x46)
  elaborates and runs (it stopped at elaboration without the models); with the kit's sequential
  cell models it fails both tests (5 and 18 errors on data), because the kit's primitive-based
  flop models do not sample in Verilator as the RTL's flops on the same lane clock do (see the
  test plan); with the project's models (``dv/cells/asap7_seq.sv``) ``make -j3 smoke`` on it
  passes both (target 211 s, 976 MB peak), and so does ``pip_dec`` with them (215 s). The RTL
  smoke build passes both on the same tree.
  ``make -j3 smoke CONFIG=sensor_hub NETLIST=<pip_wb netlist>`` (fakeregfile_32x46 in its result
  queues) stops at elaboration after 12 s (525 MB): its ports ``i_res``, ``o_res_credit``,
  ``o_vrf_wr`` and ``o_wprog`` are unpacked arrays in the RTL and flat vectors in the netlist,
  so pip_top's connections to them are illegal; no test ran. No routed netlist and no netlist of
  pip_top was run.
- ``make smoke`` (:doc:`../test-plan`, "Netlist smoke test"): on the RTL at both configurations
  (both smoke tests pass, and fail on planted faults). On the hierarchical Sensor-Hub pip_top
  netlist of the whole-chip ``make synth CONFIG=sensor_hub`` run (778,409 cells,
  83,789 flops, ``1_2_yosys.v``; slow corner -177 ps, TNS -8,448 ps, fast corner +256 ps before
  placement), ``make smoke CONFIG=sensor_hub NETLIST=<that file>`` was started at 01:24 UTC on
  the shared cores: Verilator was still elaborating it after 1 h 42 min (59 minutes of CPU
  time on a machine at a load of 12 to 24, 7.7 GB) and was stopped at the deadline, so no
  gate-level run of the smoke tests exists; its wall time and memory to completion are not
  known. A first attempt on an earlier netlist was stopped after 34 minutes (5.7
  minutes of CPU, 7.5 GB) to keep memory for the synthesis run.
- ``make pnr CONFIG=sensor_hub SYN_TOP=pip_div PNR_SMOKE=0`` under ``syn/block.sdc`` (section
  "First partition layout: pip_div"): synthesis, floorplan, placement, clock tree and global
  route completed (setup +141 ps, TNS 0 after global route); detailed route was stopped in its
  first iteration at the end of the lock window. No routed check, DRC count, routed timing at
  both corners or smoke step of a layout exists. Sensor-Hub pip_top was not laid out.
