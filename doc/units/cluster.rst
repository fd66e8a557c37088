Shared arithmetic cluster (rtl/cluster)
=======================================

The shared cluster executes the ARITH1 and ARITH2 channels' micro-ops in every lane and the
host's scalar F, D and M instructions in lane 0 (Pipit-VPU architecture, sections "Shared
arithmetic cluster" and "Host contract"). Per lane it holds one FMA (``pip_fma``), one FP
miscellaneous unit (``pip_fpmisc``), one partitioned integer multiplier (``pip_imul``) and one
iterative divide/square-root unit (``pip_div``), grouped by ``pip_cluster_lane`` inside
``pip_lane``. ``pip_cluster_sport`` in ``pip_top`` is the scalar port: it maps host requests to
unit operations, arbitrates lane 0's slots with the vector channels and returns the
responses. ``pip_cluster_a1`` in ``pip_top`` joins the lanes' divider responses and forms
ARITH1's ``i_fu_ready``.

This document is the contract between the cluster's modules, the sequencers
(:doc:`seq`) and the top level. Each unit's microarchitecture has its own document:
:doc:`fma`, :doc:`fpmisc`, :doc:`imul`, :doc:`div`.

Operations
----------

Operand roles, as the sequencer delivers them on ``pip_fu_req_t`` (:doc:`seq`,
"Functional-unit buses"): ``a`` = vs2 lane word, ``b`` = vs1 lane word or the replicated
scalar (``.vx``, ``.vf``), ``c`` = vd lane word (accumulator, multiplicand of the
multiply-add forms), ``sew`` = log2 bytes of the micro-op element (the destination width for
widening operations, the source width for narrowing ones), ``a_ext`` / ``b_ext`` = the operand
holds elements of half (``a_ext`` = 1) the micro-op width in its low bits. The operation codes
are ``pip_pkg::pip_mul_op_e`` (ARITH1) and ``pip_pkg::pip_fp_op_e`` (ARITH2); their comments
give each operation in terms of a, b and c.

Element e of a 64-bit word at width ``8 << s`` is bits ``[e*(8<<s) +: 8<<s]``; ``eact[e]``
marks it active. Inactive elements produce don't-care data (the sequencer's result stage
merges them), raise no flag and set no vxsat. ``fflags`` of a response is the OR over its
active elements, in RISC-V order {NV, DZ, OF, UF, NX} (bit 4 .. bit 0).

=============== ======== ========= ========================================================
unit            latency  channel   operations
=============== ======== ========= ========================================================
pip_fma         5        ARITH2    FP_ADD .. FP_WNMSAC
pip_fpmisc      3 (+2)   ARITH2    FP_MIN .. FP_NCVT_ROD_F_F (the lane delays its result by
                                   2 cycles, so ARITH2 has one fixed latency of 5)
pip_imul        3        ARITH1    MUL_MUL .. MUL_SMUL
pip_div         >= 4,    ARITH1    MUL_DIV .. MUL_FSQRT
                variable
=============== ======== ========= ========================================================

Latency L means: ``i_req.valid`` in cycle t gives ``o_rsp.valid`` in cycle t+L. Pipelined
units take one request per cycle, never stall and reset only their valid flags.

Floating point (FP32 at ``sew`` = 2, two elements per word; FP64 at ``sew`` = 3) follows
IEEE 754-2008 and the RISC-V "F"/"D" rules: results that are NaN are the canonical NaN
(``0x7fc00000``, ``0x7ff8000000000000``); signalling NaN inputs raise NV; subnormal inputs and
outputs are supported in full (no flush to zero); tininess is detected after rounding;
``frm`` is one of RNE (0), RTZ (1), RDN (2), RUP (3), RMM (4) (the decoder makes an FP
instruction with an invalid ``frm`` illegal). Widening FP operations read FP32 operands from
the low 32 bits of a word (``a_ext``/``b_ext`` = 1) and convert them exactly; ``.wv``/``.wf``
forms have ``a_ext`` = 0 (FP64 vs2). Conversions saturate as RISC-V "F" specifies and raise
NV for out-of-range and NaN inputs; FP_NCVT_ROD_F_F rounds to odd. vfrec7/vfrsqrt7 follow
RISC-V "V" Vector Extension 1.0, sections 13.9 and 13.10. Compares return one bit per
element in ``o_rsp.ebit`` (FP_MEQ/FP_MNE raise NV on signalling NaN only, the ordered ones on
any NaN). FP_MIN/FP_MAX follow IEEE 754-2019 minimumNumber/maximumNumber (-0 < +0).
FP_SGNJ*, FP_MERGE, FP_MV_SF and FP_CLASS raise no flag.

Integer multiply at ``sew`` 0..3: MUL_MUL .. MUL_MULHSU and the multiply-add forms at SEW;
widening forms at ``sew`` = 2*SEW with ``a_ext`` = ``b_ext`` = 1 and a 2*SEW accumulator in
``c``; MUL_SMUL: ``(a * b) >> (SEW - 1)`` with the vxrm rounding increment and saturation
(only -2^(SEW-1) x -2^(SEW-1) saturates), ``vxsat`` per active element (RISC-V "V" Vector
Extension 1.0, section 12.3). Divide: RISC-V "M" results for divide by zero (quotient all
ones, remainder the dividend) and signed overflow (quotient the dividend, remainder zero), no
flag; FP divide by zero raises DZ.

Lane module (pip_cluster_lane)
------------------------------

=================== ===== ====================== ==============================================
port                dir   type                   meaning
=================== ===== ====================== ==============================================
i_clk, i_rst_n      in    logic                  clock, synchronous active-low reset
i_unit_clk_en       in    logic [CL_NCG-1:0]     functional enables of the unit clock gates,
                                                 bit ``CL_CG_FMA``, ``CL_CG_MISC``,
                                                 ``CL_CG_MUL``, ``CL_CG_DIV`` (registered in
                                                 ``pip_cluster_top``)
i_scan_en           in    logic                  scan shift: every unit gate open (test enable)
i_mbist_en          in    logic                  MBIST access: every unit gate open
i_a1_req            in    valu::pip_fu_req_t     ARITH1 micro-op of this lane
o_a1_rsp            out   valu::pip_fu_rsp_t     ARITH1 multiplier result (3 cycles)
o_a1_div_valid      out   logic                  this lane's divider result is held
o_a1_div_rsp        out   valu::pip_fu_rsp_t     the held divider result
i_a1_div_ack        in    logic                  every lane holds its result: all are taken
o_a1_div_busy       out   logic                  the divider holds a vector micro-op
                                                 (registered)
i_a2_req            in    valu::pip_fu_req_t     ARITH2 micro-op of this lane
o_a2_rsp            out   valu::pip_fu_rsp_t     ARITH2 result (5 cycles)
i_s_sel             in    logic [CL_NSLOT-1:0]   scalar request to a pipelined unit this
                                                 cycle, one registered valid per unit, bit
                                                 ``pip_cl_unit_e`` (one-hot or zero; lane 0
                                                 only, zero elsewhere)
i_s_req             in    valu::pip_fu_req_t     the request as a one-element micro-op
o_s_rsp_valid       out   logic                  scalar result of a pipelined unit, 5 cycles
                                                 after its ``i_s_sel`` bit
o_s_rsp             out   valu::pip_fu_rsp_t     that result
i_sd_valid          in    logic                  scalar request to the divider
o_sd_ready          out   logic                  the divider accepts it
i_sd_req            in    valu::pip_fu_req_t     the request
o_sd_rsp_valid      out   logic                  scalar divider result held
i_sd_rsp_ready      in    logic                  taken
o_sd_rsp            out   valu::pip_fu_rsp_t     the result
=================== ===== ====================== ==============================================

Routing: an ARITH1 request goes to ``pip_imul`` for MUL_MUL .. MUL_SMUL and to ``pip_div``
otherwise; an ARITH2 request to ``pip_fma`` for FP_ADD .. FP_WNMSAC and to ``pip_fpmisc``
otherwise. A scalar request in cycle t enters its unit in cycle t; the scalar port guarantees
that the unit's channel sends no vector request in that cycle (assertion). The lane tags the
slot and takes the unit's result off the pipeline at the fixed latency, padded to 5 cycles
for every pipelined unit (the multiplier's scalar result is delayed by 2), so the scalar
results of the pipelined units never collide.

Scalar select timing: the scalar port decodes the slot's unit before its slot register, so each
unit's bit of ``i_s_sel`` comes from its own flop, and the lane's request multiplexer of that
unit (scalar request or the channel's micro-op) is selected directly by that flop. The input
path of a scalar request into a unit's first stage is then the request's data through one
2:1 multiplexer level; no unit compare and no decode fan-out sit on it.

Unit clock gates: the four units run on gated copies of the lane clock (``pip_icg``, one per
unit; the lane's tag and pad registers stay on the lane clock). ``pip_cluster_top`` registers
the enables: FMA and FP miscellaneous while the ARITH2 sequencer is not idle, multiplier and
divider while ARITH1 is not idle, and in lane 0 all four also while the scalar port is not
idle or a scalar request is offered; reset sets them, so every unit sees the reset edges after
the first. A sequencer is not idle from the cycle after it accepts an instruction (its first
micro-op reaches a unit four cycles after acceptance at the earliest) until its last result
has left the units and its result stage; the scalar port from the cycle after its request
handshake (slot two cycles after the handshake at the earliest) until its response. So the
registered enable opens a gate at least one cycle before the unit's first request and closes
it at least one edge after the unit's last result, which clears the unit's valid flags; a
gated unit keeps its other flops. No latency changes. Scan enable and MBIST open every gate.
Assertions: while a unit's gate is closed, no request reaches it and it shows no result or
pending state.

Register bank clock gates: inside ``pip_imul``, ``pip_fma_core``, ``pip_fpmisc``,
``pip_fpmisc_cvt`` and the four modules of ``pip_div``, and for the lane's four pad stages, each
pipeline stage's datapath registers load on their own gated copy of the unit clock (``pip_icg``)
whose enable is the load condition the register had as enable (the valid flag of the stage
before, qualified where the unit qualifies it); the valid flags, the tags and the divider's
control state stay on the unit or lane clock. A register bit with an enable costs a flop and a
multiplexer of two cells in the kit (it has no enable flop); a gate costs one cell per bank. The
gate's latch samples the enable while the clock is low, so an enable that is valid before the
rising edge loads the bank on that edge, as the enable did; behaviour and latency are unchanged.
``i_scan_en`` opens every bank gate (the port defaults to 0 where a unit is instantiated alone);
while it is high the banks load outside their enables, so the assertions of the units, of their
wrappers and of ``pip_cluster_lane`` are disabled by it as by reset (integration guide, "DFT").

The divider's vector port (``pip_div``): a request is taken when ``i_req.valid``; the unit is
busy from the next cycle until its held result is acknowledged. Its result is held until
``i_a1_div_ack``. The scalar port of the divider is valid/ready on both sides; a scalar
request waits only for the vector element operation in progress, runs, and the vector
micro-op resumes with its next element.

Divider and ARITH1 control (pip_cluster_a1)
-------------------------------------------

``i_fu_ready`` of ARITH1 is registered: low while any lane's divider is busy, in the cycle
after the sequencer sent an iterative micro-op (the sequencer itself does not fire in the
cycle after an iterative micro-op, :doc:`seq`), and in the cycle before a scalar multiply
takes lane 0's multiplier. The ARITH1 response to the sequencer is the multiplier's response
or, when every lane holds a divider result, the joined divider results (acknowledged in that
cycle). The two never coincide: a divider takes at least 4 cycles, more than the
multiplier's 3, and no micro-op follows an iterative one until its response.

Scalar port (pip_cluster_sport)
-------------------------------

Host side: the scalar arithmetic port of the host interface specification
(``i_sreq_*``/``o_sreq_ready``, ``o_srsp_*``; ``pip_sreq_t``, ``pip_srsp_t``). A request is taken
into the input register when it is free. Each cycle the port decides the next cycle's slot:

* A request for a pipelined unit (FP add/multiply/fused, FP miscellaneous, integer multiply)
  takes lane 0's unit in the cycle after it is in the input register, unless the previous
  slot of that channel was scalar (vector work keeps at least every other slot); the
  channel's ``i_fu_ready`` is low in the cycle before the scalar slot, so the channel's
  vector micro-op of that slot slips by one cycle in all lanes.
* A divide or square root goes to lane 0's divider scalar port (valid/ready).
* Responses: pipelined results come back 5 cycles after their slot; the divider's result
  is taken in a cycle without a pipelined result. Both go through the output register to
  ``o_srsp_*`` with their request's id.

Scalar fmadd.d: accepted in cycle 0, input register in cycle 1, FMA slot in cycle 2 (3 after
one wait), result in cycle 7 (8), ``o_srsp_valid`` in cycle 8 (9): at most 9 cycles from the
request handshake to the response, under full vector FMA load.

Mapping (a, b, c of the unit request from the host operands rs1/rs2/rs3 = ``a``/``b``/``c`` of
``pip_sreq_t``), one active element (``eact`` = 1), ``frm`` = the request's ``rm``:

============================ ============================ =====================================
host op                      unit op (sew)                operands and result
============================ ============================ =====================================
FADD, FSUB, FMUL             FP_ADD, FP_SUB, FP_MUL       a = rs1, b = rs2
FMADD, FMSUB, FNMSUB, FNMADD FP_MACC, FP_MSAC, FP_NMSAC,  a = rs1, b = rs2, c = rs3
                             FP_NMACC
FDIV, FSQRT                  MUL_FDIV, MUL_FSQRT (div)    a = rs1, b = rs2
FSGNJ, FSGNJN, FSGNJX        FP_SGNJ, FP_SGNJN, FP_SGNJX  a = rs1, b = rs2
FMIN, FMAX                   FP_MIN, FP_MAX               a = rs1, b = rs2
FEQ, FLT, FLE                FP_MEQ, FP_MLT, FP_MLE       a = rs1, b = rs2; result ebit[0]
FCLASS                       FP_CLASS                     a = rs1
FCVT to W/WU                 FP_CVT_X(U)_F (S, sew 2),    result sign-extended from bit 31
                             FP_NCVT_X(U)_F (D, sew 3)
FCVT to L/LU                 FP_WCVT_X(U)_F (S, sew 3,
                             a_ext 1), FP_CVT_X(U)_F (D)
FCVT from W/WU               FP_CVT_F_X(U) (S, sew 2),
                             FP_WCVT_F_X(U) (D, sew 3,
                             a_ext 1)
FCVT from L/LU               FP_NCVT_F_X(U) (S, sew 3),
                             FP_CVT_F_X(U) (D)
FCVT.D.S, FCVT.S.D           FP_WCVT_F_F (sew 3, a_ext    
                             1), FP_NCVT_F_F (sew 3)
MUL, MULH, MULHSU, MULHU     MUL_MUL, MUL_MULH,           a = rs1, b = rs2; ``word``: sew 2,
                             MUL_MULHSU, MUL_MULHU        result sign-extended from bit 31
DIV, DIVU, REM, REMU         MUL_DIV, MUL_DIVU, MUL_REM,  a = rs1 (dividend), b = rs2; ``word``
                             MUL_REMU (div)               as for MUL
============================ ============================ =====================================

Single-precision inputs that are not NaN-boxed (upper 32 bits not all ones) are the canonical
NaN; single-precision results are NaN-boxed. fflags of a scalar response are those of its
own element only: no vector flag reaches it and no scalar flag reaches a vector instruction.

Tests
-----

Unit benches compare every unit with the reference model's FP and integer functions (called
over DPI) and with the softfloat corner-vector file (``dv/tests/cases/fp_corner``): every
operation at every width, every rounding mode, active and inactive elements. The top level
runs FP and multiply/divide instructions through the host interface against the model,
random scalar requests interleaved with vector work, and the benchmarks of independent
``vfmacc.vv`` at LMUL=4 (FMAs per cycle, target at least 7) and the scalar ``fmadd.d`` under
full vector FMA load (cycles, target at most 9).

Status
------

Files of the cluster's control and glue: ``rtl/cluster/pip_cluster_pkg.sv`` (the per-lane
bundles between ``pip_cluster_top`` and ``pip_lane``), ``pip_cluster_lane.sv``,
``pip_cluster_a1.sv``, ``pip_cluster_sport.sv`` (listed in ``rtl/cluster/cluster.f`` after the
units' lists); ``rtl/top/pip_cluster_top.sv`` holds the ARITH1 and ARITH2 sequencers,
``pip_cluster_a1`` and ``pip_cluster_sport`` inside ``pip_top``.

Run at both configurations:

* Verilator ``-Wall`` and slang lint of ``pip_top`` with the four units, Verible format of the
  cluster's files, Yosys elaboration of ``pip_top`` (``make elab``: no latch, loop, undriven or
  multiply driven net).
* ``dv/tests/seq_cluster`` (``pip_seq`` with ``pip_cluster_lane`` and ``pip_cluster_a1``
  against the model, ARITH1 and ARITH2, with and without scalar slots): 26 of 26 tests pass.
* The top-level bench ``dv/tests/top_vpu`` in ``make test`` (``.ci/run``, both
  configurations): every test passes with ARITH1, ARITH2 and PERM built, including the
  cluster's tests (``directed_fp``, ``rand_mul``, ``rand_div``, ``rand_fp``, ``illegal_frm``,
  ``rand_sreq``, ``rand_cluster_mix``, ``rand_cluster_reset``, the ``fir``, ``fir32`` and
  ``conv`` traces), except ``bench_chain``, listed in :doc:`../known-issues`.
* Unit benches ``fma``, ``fpmisc``, ``imul`` and ``div`` (against the reference model and the
  softfloat corner vectors) pass in ``make test``.
* Benchmarks at Edge-DSP: independent FP32 ``vfmacc.vv`` at LMUL=4: 8.0 FMAs per cycle
  (target at least 7); scalar ``fmadd.d`` under full vector FMA load: 8 cycles from the request
  handshake to the response at the largest (target at most 9); three-operand streams from the
  same bank: 0.008 conflict cycles per micro-op, 1.0 EG micro-op per cycle.

Area of the lane
----------------

``make synth CONFIG=sensor_hub SYN_TOP=pip_cluster_lane`` (hierarchical, :doc:`syn`) before and
after the constant-column change of the multiplier arrays (:doc:`imul`, "Constant columns";
:doc:`fma`, "Pipeline") and the register bank clock gates above; the second run is of the RTL
before the Booth output change of ``pip_imul_booth`` (below):

=========================== ================== ==================
figure                      before             after
=========================== ================== ==================
cells (flops)               112,026 (5,838)    86,558 (5,400)
area                        13,863 um^2        10,792 um^2
``u_imul``                  37,390             25,315
``u_fma.u_core64``          32,792             25,182
``u_fma.u_core32``          9,988              8,106
``u_div`` (four modules)    17,623             15,496
``u_fpmisc`` (cvt0, cvt1)   9,100              8,481
lane top level              4,188              3,033
slow corner, worst setup    -248 ps (in to      -91 ps (in to
                            register)          register)
register to register        +505 ps            +455 ps
fast corner setup / hold    +478 / -2 ps       +559 / -12 ps
=========================== ================== ==================

The worst paths of both runs go from the scalar slot select ``i_s_sel`` through a unit's
request multiplexer into its stage-1 rows (``u_fma.u_core64`` before, ``u_imul`` after), under
the unit-level SDC's 800 ps input delay. 38 clock gates sit in the lane after the change (four
unit gates, four pad gates, 30 bank gates). In the second run's netlist 1,836 buffers sat
between ``pip_imul_booth``'s field wires and its output port (the flow buffers every output
bit that another named wire also carries); ``pip_imul_booth`` now writes the field straight
into its output, proved equivalent to the measured version with eqy; the cells this saves were
not measured.

Checks of these changes: eqy (``abc pdr``, internal names hidden, ports matched) proves the
partial products and both product trees of ``pip_imul`` and of ``pip_fma_core`` at P = 24 and
53, connected as the units connect them, equal to their versions before the change, and
``pip_imul_booth`` equal to its measured version. The clock gates change the clocking, which
eqy does not compare here; they and the masked stage-1 registers are checked by the unit
benches (fma, imul, div, fpmisc) and ``seq_cluster`` at both configurations (28 of 28 tests
pass at each), the top level's ``rand*`` and ``trace_*`` tests at Sensor-Hub (41 pass; the
two expected failures of :doc:`../known-issues`, ``trace_ldst_seg`` and
``trace_seg_transpose``, stay) and Edge-DSP's ``bench_vfmacc`` (8.000 FMAs per cycle) and
``bench_sfma`` (largest ``fmadd.d`` latency 8 cycles under 7.396 vector FMAs per cycle). Lint
(Verilator ``-Wall``, slang) of ``pip_top`` at both configurations, ``make elab`` at
Sensor-Hub and ``make eqy`` (``pip_fma_csa`` at its default parameters) are clean.
Planted faults in a scratch copy, each caught by its unit bench: a stage gate one stage early
(imul: 357 mismatches), two FMA stage gates swapped (2,926 mismatches), the recurrence gate
without its step condition (div: assertion in ``pip_div_round``), the FP miscellaneous output
gate one stage early (501 mismatches), a stage-1 column mask without the carry shift (imul:
``a_rows_live``).

Not run: synthesis and timing of the cluster's control and of ``pip_top`` with the cluster
(``make synth``; the units alone were synthesized, see their documents); the scalar port's slot planning
(input port to the channels' ready registers) and the lane's vector/scalar request multiplexer
in front of each unit are the paths to check there.
