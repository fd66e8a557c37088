Divide and square-root unit (pip_div)
=====================================

``pip_div`` is the iterative unit of the shared cluster (:doc:`cluster`): one instance per lane
in ``pip_cluster_lane``, behind the ARITH1 channel for vector micro-ops and, in lane 0, behind
the scalar port for the host's divide, remainder and square-root instructions. It executes
integer divide and remainder at SEW 8 to 64, FP divide (both operand orders) and FP square
root on FP32 and FP64, one element after another, with a radix-4 digit recurrence shared by
all three.

Files: ``rtl/pkg/pip_div_pkg.sv`` (stage records, element helpers, rounding helpers),
``pip_div.sv`` (top), ``pip_div_seq.sv`` (element sequencer: request registers, admission,
result words, responses), ``pip_div_unpack.sv`` (operand unpack and normalization, two
stages), ``pip_div_rec.sv`` (digit recurrence), ``pip_div_round.sv`` (result stages: sign,
normalization, rounding, packing, flags). File list ``rtl/cluster/div.f`` (included by
``rtl/cluster/cluster.f``).

Operations
----------

Operand roles are those of the functional-unit bus (:doc:`seq`, "Functional-unit buses";
:doc:`cluster`, "Operations"): ``a`` is the vs2 lane word, ``b`` the vs1 lane word or the
replicated scalar. Element e at width ``W = 8 << sew`` is bits ``[e*W +: W]``; only elements
with ``eact[e] = 1`` are computed, the others are skipped and read as zero in the response
word (the sequencer merges them). ``a_ext``, ``b_ext``, ``c``, ``ebit``, ``ebase`` and ``vxrm``
are not used; ``o_rsp.ebit`` and ``o_rsp.vxsat`` are zero.

============ ====== ===========================================================================
op           sew    element result
============ ====== ===========================================================================
MUL_DIVU     0..3   ``a / b`` unsigned, rounded toward zero; ``b = 0``: all ones
MUL_DIV      0..3   ``a / b`` signed, rounded toward zero; ``b = 0``: all ones (-1);
                    ``a = -2^(W-1), b = -1``: ``a`` (signed overflow)
MUL_REMU     0..3   ``a mod b`` unsigned; ``b = 0``: ``a``
MUL_REM      0..3   signed remainder with the sign of ``a``; ``b = 0``: ``a``;
                    ``a = -2^(W-1), b = -1``: 0
MUL_FDIV     2, 3   ``a / b`` (vfdiv.vv/.vf: vs2 / vs1)
MUL_FRDIV    2, 3   ``b / a`` (vfrdiv.vf: rs1 / vs2)
MUL_FSQRT    2, 3   ``sqrt(a)``
============ ====== ===========================================================================

Integer operations raise no flag (The RISC-V Instruction Set Manual, Volume I: Unprivileged
ISA, "M" Standard Extension for Integer Multiplication and Division, section "Division
Operations"; RISC-V "V" Vector Extension 1.0, section 11.11). FP operations (RISC-V "V"
Vector Extension 1.0, sections 13.4 and 13.8; IEEE 754-2008, section 5.4.1) are correctly
rounded in ``frm``: RNE (0), RTZ (1), RDN (2), RUP (3), RMM (4); FP32 elements are
``sew`` = 2 (two per word), FP64 ``sew`` = 3. Subnormal inputs and outputs are supported in
full, tininess is detected after rounding, and every NaN result is the canonical NaN
(``0x7fc00000``, ``0x7ff8000000000000``). ``fflags`` of a response is the OR over the active
elements, {NV, DZ, OF, UF, NX} in bits 4 to 0. The sequencer asserts that a request names one
of the seven operations, that FP operations come at ``sew`` 2 or 3 and that ``frm`` is at
most 4 (the decoder and the host resolve other encodings).

Special FP cases, decided in the first unpack stage; they take no digit:

========================================== ==================== ======
operands (divide x / y, after the swap)    result               flags
========================================== ==================== ======
x or y NaN                                 canonical NaN        NV if either is a signalling NaN
x = inf and y = inf                        canonical NaN        NV
x = inf                                    inf, sign x ^ y      none
y = inf                                    zero, sign x ^ y     none
x = 0 and y = 0                            canonical NaN        NV
y = 0 (x finite, nonzero)                  inf, sign x ^ y      DZ
x = 0                                      zero, sign x ^ y     none
square root: NaN                           canonical NaN        NV if signalling
square root: +0 or -0                      the operand          none
square root: x < 0 (including -inf)        canonical NaN        NV
square root: +inf                          +inf                 none
========================================== ==================== ======

(IEEE 754-2008, sections 6.2, 7.2 and 7.3; RISC-V unprivileged ISA, "F" Standard Extension,
section "NaN Generation and Propagation".) All other cases go through the recurrence and the
rounding stages, which raise OF (with the result infinity or the largest finite number by the
rounding mode, IEEE 754-2008, section 7.4), UF (tiny after rounding and inexact, section 7.5)
and NX ("Rounding" below).

Ports
-----

================ ===== ========================== =============================================
port             dir   type                       meaning
================ ===== ========================== =============================================
i_clk, i_rst_n   in    logic                      clock, synchronous active-low reset
i_scan_en        in    logic                      scan shift: the register clock gates open
                                                  (default 0)
*vector port*
i_req            in    valu::pip_fu_req_t         ARITH1 micro-op of this lane; taken whenever
                                                  ``i_req.valid`` (none while ``o_busy``)
o_busy           out   logic                      flop: high from the cycle after a request
                                                  until the cycle after ``i_rsp_ack``
o_rsp_valid      out   logic                      flop: the micro-op's result is held
o_rsp            out   valu::pip_fu_rsp_t         the result word and fflags (``valid`` equals
                                                  ``o_rsp_valid``), held until ``i_rsp_ack``
i_rsp_ack        in    logic                      the held result is taken (only while
                                                  ``o_rsp_valid``)
*scalar port*
i_sreq_valid     in    logic                      scalar request (lane 0; 0 in other lanes)
o_sreq_ready     out   logic                      flop: no scalar operation held
i_sreq           in    valu::pip_fu_req_t         the request, one active element; held while
                                                  valid and not ready
o_srsp_valid     out   logic                      flop: scalar result held
i_srsp_ready     in    logic                      taken
o_srsp           out   valu::pip_fu_rsp_t         the result: the element in its slot, other
                                                  bits zero; the element's fflags only
================ ===== ========================== =============================================

The scalar port takes one operation at a time: ``o_sreq_ready`` falls after a request
handshake and rises in the cycle after its response handshake. NaN-boxing of FP32 operands
and results and the sign extension of 32-bit integer results are done by the scalar port
module (:doc:`cluster`, "Scalar port").

Structure
---------

::

   i_req ──► vector requests ─┐                                       ┌─► vector word ─► o_rsp
                              ├─► adm ─► U1 ─► U2 ─► REC ─► R1 ─► R2 ─┤
   i_sreq ─► scalar request ──┘                                       └─► scalar word ─► o_srsp

   adm: pip_div_seq; U1, U2: pip_div_unpack; REC: pip_div_rec; R1, R2: pip_div_round;
   vector and scalar result words with their flags: pip_div_seq

======= ================= =====================================================================
stage   module            work (one element)
======= ================= =====================================================================
adm     pip_div_seq       pick the element (scalar first), extract it from the lane words at
                          ``sew``, swap operands for MUL_FRDIV
U1      pip_div_unpack    integer: sign extension, magnitudes ``|x|``, ``|y|`` (one 64-bit
                          increment), quotient and remainder signs, divide by zero; FP: sign,
                          exponent, significand left-aligned in 64 bits, class, special result
U2      pip_div_unpack    leading-zero counts of both operands; integer: digit count; FP:
                          normalization shift of subnormal significands, exponent adjust
load    pip_div_rec       integer: dividend split ``|x| >> 2d`` / ``|x| << (64 - 2d)``, 3 *
                          divisor (one adder); FP: initial remainder, divisor, 3 * divisor,
                          biased result exponent, digit count
REC     pip_div_rec       one radix-4 digit per cycle (below)
R1      pip_div_round     integer: quotient or remainder and its sign; FP: fixed shift of the
                          quotient or root to bit 63, sticky bit (remainder nonzero), exponent
R2      pip_div_round     integer: negation, all ones for a divide by zero; FP: right shift of
                          a subnormal result with sticky, overflow limit
write   pip_div_round,    FP: rounding increment, packing, special results, flags
        pip_div_seq       (combinational from R2); the element is written into the result word
======= ================= =====================================================================

Each stage holds at most one 64-bit add or shift of logic depth. Only U1 and U2 hold an
element waiting for the recurrence; R1 and R2 never stall.

Digit recurrence
----------------

Restoring radix-4 recurrence (Ercegovac and Lang, "Division and Square Root: Digit-Recurrence
Algorithms and Implementations", restoring division and square root by digit recurrence).
Registers: partial remainder R (64 bits), the dividend or radicand bits still to bring down
(64 bits, left-aligned), the quotient or root Q (64 bits), divisor D and 3D.

* Divide: ``X = 4R + next 2 bits``; candidates ``X - D``, ``X - 2D``, ``X - 3D``; digit q = the
  number of non-negative candidates; ``R = X - qD``, ``Q = 4Q + q``. R stays below D.
* Square root: ``X = 16R + next 4 bits``; candidates ``X - (8Q + 1)``, ``X - (16Q + 4)``,
  ``X - (24Q + 9)`` (the digit q satisfies ``(4Q + q)^2 <= 16 M``, M the radicand consumed so
  far); ``R = X - q(8Q + q)``, ``Q = 4Q + q``. R stays at most 2Q.

The three candidates are 67-bit subtractions computed in parallel; the third one passes a 3:2
carry-save stage first (``X + ~(3D) + 1``, or ``X + ~(16Q + 7) + ~(8Q)`` for the square root),
so a digit step is one carry-propagate adder, the sign selection and a 4-to-1 multiplexer.
Operand set-up:

* Integer: with ``lz`` the leading-zero count in 64 bits, the quotient has at most
  ``L = lz(|y|) - lz(|x|) + 1`` bits; ``d = ceil(L / 2)`` digits (0 when ``L <= 0``, x = 0 or
  y = 0). R starts at ``|x| >> 2d``, the bits to bring down are ``|x| << (64 - 2d)``. After d
  digits Q is the quotient and R the remainder of the magnitudes.
* FP divide: significands ``mx``, ``my`` with the hidden bit at bit 52 (FP32 significands
  carry 29 zero bits below; they cancel); ``Q = floor(mx * 2^(2n-1) / my)`` with n = 13 (FP32)
  or 28 (FP64) digits: R starts at ``mx >> 1``, the only bit to bring down is ``mx[0]``. Q has
  25 or 26 (FP32) / 55 or 56 (FP64) bits: the significand, a round bit and at least the final
  remainder as sticky bit.
* FP square root: the radicand is the significand with an even exponent (one leading zero bit
  when the exponent is even), n = 13 (FP32, 26 root bits) or 27 (FP64, 54 root bits) digits;
  the result exponent is ``floor(e / 2)``.

Rounding
--------

R1 shifts the quotient or root by a fixed amount per format and quotient length so that its
leading one is at bit 63; the significand is then bits 63 .. 11 (FP64) or 63 .. 40 (FP32),
followed by the round bit, and the sticky bit is the OR of the bits below and of the final
remainder (nonzero when the result is not exact). The biased exponent e of bit 63 is the
operands' exponent difference plus the bias, less one for a short quotient, or
``floor(e_x / 2)`` plus the bias for a square root. For ``e <= 0`` R2 shifts right by
``1 - e`` (at most 63) and ORs the bits shifted out into the sticky bit. The result stage adds
the rounding increment (IEEE 754-2008, section 4.3: RNE on round bit and sticky bit or odd
last bit, RDN / RUP on the sign and any discarded bit, RMM on the round bit), takes a carry out
of the significand into the exponent, and a subnormal significand that rounds up to the hidden
bit becomes the smallest normal number.

Tininess and overflow need no second rounding: with integer significands ``mx``, ``my`` in
``[2^(p-1), 2^p)``, a quotient ``mx / my`` below 1 is at most ``1 - 1/my < 1 - 2^-p`` and one
below 2 at most ``2 - 2^(1-p)`` (exact); rounding at
full precision therefore never carries to the next power of two, so a result is tiny after
rounding exactly when ``e <= 0`` (IEEE 754-2008, section 7.5) and it overflows exactly when
``e`` reaches the all-ones exponent field (section 7.4), before or after rounding alike. A
square root is never tiny and never overflows (its carry, possible in RUP, only moves the
exponent up by one). UF is raised for ``e <= 0`` when the result is inexact; an overflow gives
infinity in RNE, RMM and in RUP (positive) or RDN (negative), the largest finite number
otherwise, with OF and NX. An assertion checks that no FP quotient carries.

Iteration counts and cycles
---------------------------

An element of d digits occupies the recurrence for ``d + 1`` cycles (load and d steps). The
next element is admitted to the unpack stages when the recurrence has at most 2 digits left,
so it is loaded in the cycle the current element leaves; with the two unpack stages this gives
``max(d + 1, 3)`` cycles per element in a micro-op.

=================== ====================================== ============================
element             digits d                               cycles per element
=================== ====================================== ============================
integer, SEW 8      ``ceil(L/2)``, 0 .. 4                  3 .. 5
integer, SEW 16     0 .. 8                                 3 .. 9
integer, SEW 32     0 .. 16                                3 .. 17
integer, SEW 64     0 .. 32                                3 .. 33
FP32 divide         13                                     14
FP64 divide         28                                     29
FP32 square root    13                                     14
FP64 square root    27                                     28
FP special case     0                                      3
=================== ====================================== ============================

Latency of a micro-op requested in cycle t with active elements 1 .. k (in slot order, digits
``d_1 .. d_k``): ``o_rsp_valid`` is high from cycle ``t + 7 + d_k + sum(max(d_i + 1, 3), i <
k)``; with no active element from cycle t + 4 (a counter holds the response back so that it
comes at least 4 cycles after the request, after the multiplier's 3, :doc:`cluster`,
"Divider and ARITH1 control"). Examples: FP64 divide 35 cycles, FP32 divide (two elements)
34, FP64 square root 34, integer SEW 64 at most 39, SEW 32 at most 40, SEW 16 at most 42, SEW
8 at most 46.

Control state
-------------

================== =========================================================================
state (flops)      meaning and transitions
================== =========================================================================
busy, rsp_valid    IDLE (0, 0) --request--> RUN (1, 0) --last element written, latency
                   counter done--> HOLD (1, 1) --``i_rsp_ack``--> IDLE
pending mask       active elements of the vector micro-op not yet admitted; loaded by the
                   request, one bit cleared per admitted element
in-flight count    vector elements admitted and not yet written (at most 4)
latency counter    0 .. 2 cycles since the request
scalar busy,       scalar operation accepted / not yet admitted / result held; busy falls
pending, rsp_valid with the response handshake
stage valid flags  U1, U2, REC, R1, R2
digit counter      digits left in REC; REC is done when it is 0
================== =========================================================================

The micro-op is done when the pending mask is empty and the in-flight count reaches 0: the
last element's write and ``o_rsp_valid`` take the same clock edge. Reset clears all of the
above; request registers, stage records and result words have enables and no reset (the
vector result word and flags are cleared by the request). Each enable is a clock gate per
register bank (``pip_icg``; the recurrence registers' gate is open when they load or step),
opened by ``i_scan_en`` (:doc:`cluster`, "Register bank clock gates").

Scalar interleaving
-------------------

Admission takes at most one element per cycle, only when both unpack stages are empty and the
recurrence is empty or has at most 2 digits left. A pending scalar operation is admitted first;
otherwise the lowest active vector element not yet admitted. A scalar request therefore waits
only for the vector element in progress (the one in the recurrence, or the one admitted before
the scalar request arrived), runs between two elements of the vector micro-op, and the micro-op
then resumes with its next element. From the scalar request handshake in cycle a,
``o_srsp_valid`` is high from cycle ``a + 7 + d_s`` on an idle unit (d_s the scalar element's
digits) and at most ``a + 7 + d_s + max(d_v, 2)`` behind a vector element of d_v digits, so at
most ``a + 39 + d_s``. The scalar result and flags go to the scalar result register only; the
vector flags are the OR of the vector elements only. While a scalar operation runs, the vector
micro-op's response comes correspondingly later in every lane, as all lanes' results are
acknowledged together.

Assertions
----------

At the end of each module (``ifndef SYNTHESIS``): no vector request while busy; acknowledge
only with a held response; vector and scalar responses held and stable until taken; the
vector response at least 4 cycles after its request; scalar request stable while not ready,
with exactly one active element; legal operations, ``sew`` and ``frm``; element results only
for elements in flight; in-flight count at most 4; admission only into empty unpack stages;
the prepared operands stable while held; digit counter at most 32; partial remainder below
the divisor (divide) and at most twice the root (square root); FP quotient and root
normalized as the result stages expect; no rounding carry out of a subnormal significand nor
out of a quotient significand; control inputs known.

What was run
------------

* Lint: Verilator 5.052 ``-Wall`` with ``lint/verilator.vlt`` and slang with ``lint/slang.f``,
  top ``pip_div`` and each of its submodules alone, and ``pip_top`` with the unit in place,
  Edge-DSP and Sensor-Hub: no warning. Verible format check: clean.
* Yosys ``read_slang`` elaboration of ``pip_div`` alone with the checks of ``make elab``, and
  ``make elab`` of the whole design (both configurations): no latch, loop, undriven or
  multiply driven net, no asynchronous reset.
* ``make synth CONFIG=edge_dsp SYN_TOP=pip_div`` (ASAP7, 2 ns, post-synthesis without wire
  parasitics): 16528 cells per lane; worst setup slack at the slow corner +524 ps, in R2 (the
  subnormal right shift with its sticky bit, 1.43 ns of data arrival); the recurrence's
  remainder register +775 ps (1.16 ns); U1 +699 ps; the result-word write +800 ps; no hold
  violation at either corner. Place and route were not run.
* Unit bench ``dv/tests/div`` (tests ``short``, ``long``, ``reset``, ``fp_corner``,
  ``fp_corner_model``): 10 of 10 passed (both configurations).
* A simulation harness kept outside the repository (Verilator, random initial state,
  assertions on), six seeds per configuration; per configuration 614,856 vector micro-ops and
  309,815 scalar operations with random operations, SEW, rounding modes, ``eact``, corner
  operands (zeros, infinities, quiet and signalling NaNs, subnormals, powers of two, operands
  near the overflow and underflow thresholds, quotients exactly halfway between two subnormal
  numbers), acknowledge delays, scalar requests with response backpressure, and resets under
  traffic. Expected values: the reference model's ``fp::div``, ``fp::sqrt`` and integer
  rules; every FP result (406,467 FP micro-ops per configuration) was also checked against
  Berkeley SoftFloat 3e through softfloatpy, and the 1146 divide and 330 square-root cases of
  the SoftFloat corner file ran on both ports in every run: no mismatch. The cycle counts of
  308,856 micro-ops per configuration without scalar traffic equal the latency formula above;
  scalar operations stayed within the bound of "Scalar interleaving" (largest excess over
  ``7 + d_s``: 32 cycles).
* Not run: gate-level simulation, layout, formal proofs, coverage measurement.
