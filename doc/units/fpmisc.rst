FP miscellaneous unit (pip_fpmisc)
==================================

``pip_fpmisc`` is the floating-point miscellaneous unit of one lane of the shared cluster
(:doc:`cluster`). It executes the ARITH2 operations ``FP_MIN`` .. ``FP_NCVT_ROD_F_F`` of
``pip_pkg::pip_fp_op_e`` on one 64-bit lane word per cycle, for vector micro-ops and, in lane 0,
for the host's scalar F and D instructions that the scalar port maps to them: minimum and
maximum, sign injection, compares, classify, merge, scalar move, the reciprocal and
reciprocal square-root estimates, and every single-width, widening and narrowing conversion
between FP32, FP64 and 16-, 32- and 64-bit integers. Elements are FP32 (``sew`` = 2, two per
word) or FP64 (``sew`` = 3, one per word).

Files (list ``rtl/cluster/fpmisc.f``, in dependency order):

=============================== ===========================================================
file                            content
=============================== ===========================================================
``rtl/pkg/pip_fpmisc_pkg.sv``   unit-private package: rounding-mode and flag encodings,
                                canonical NaNs, conversion controls, the stage 1 and stage 2
                                register types of a conversion element, the rounding
                                increment
``pip_fpmisc_est.sv``           the two 128-entry 7-bit estimate tables (combinational)
``pip_fpmisc_cmp.sv``           min/max, sign injection, compares, classify, merge, move of a
                                lane word (combinational, stage 1)
``pip_fpmisc_rnd.sv``           stage 3 of a conversion element: rounding, saturation,
                                estimate lookup, special values, packing, flags
                                (combinational)
``pip_fpmisc_cvt.sv``           one conversion element: decode, unpack (stage 1), shift and
                                normalization (stage 2), its two registers, and
                                ``pip_fpmisc_rnd``
``pip_fpmisc.sv``               the unit: operation class, element sources, two conversion
                                elements, pipeline registers, result select, output register
=============================== ===========================================================

``pip_fpmisc`` also uses ``pip_lzc`` (:doc:`common`).

Ports
-----

=========== ===== ============================== ===============================================
port        dir   type                           meaning
=========== ===== ============================== ===============================================
i_clk       in    logic                          clock
i_rst_n     in    logic                          synchronous reset, active low (valid flags only)
i_scan_en   in    logic                          scan shift: the stage clock gates open (default 0)
i_req       in    pip_valu_pkg::pip_fu_req_t     micro-op of this lane
o_rsp       out   pip_valu_pkg::pip_fu_rsp_t     result, 3 cycles later (registered)
=========== ===== ============================== ===============================================

The unit reads ``valid``, ``op``, ``sew``, ``a``, ``b``, ``ebit`` (FP_MERGE), ``eact`` slots 0 and 1
and ``frm``. ``a_ext`` must be 1 for the widening conversions and 0 otherwise (assertion); the
operation alone selects the source layout. ``c``, ``b_ext``, ``vxrm`` and ``ebase`` are ignored.
``o_rsp.vxsat`` is always 0.

Timing
------

Fixed latency 3, fully pipelined, never stalls: ``i_req.valid`` in cycle t gives ``o_rsp.valid``
in cycle t+3 with that micro-op's result; one micro-op per cycle, any mix of operations. The
cluster lane delays the result by 2 more cycles so that ARITH2 has the single latency 5
(:doc:`cluster`).

======= =================================================================================
stage   logic
======= =================================================================================
1       operation decode; ``pip_fpmisc_cmp`` (one 63-bit magnitude compare per element, then
        selects) for the non-conversion operations; for each conversion element: source
        select, unpack and class, two's complement magnitude of an integer source (one
        64-bit increment), exponent and shift amounts (each one constant minus the exponent
        field)
2       conversion elements: 64-bit leading-zero count and normalizing left shift, or right
        shift with guard and sticky masks; biased result exponent; estimate exponent; the
        non-conversion result passes through
3       conversion elements: one 53-bit significand increment or one 64-bit integer
        increment (rounding and negation in the same adder), saturation and overflow
        checks, estimate table lookup, special values, packing, flags; result select and
        the active-element mask of the flags; output register
======= =================================================================================

Each stage has at most one wide adder (up to 64 bits) on its path, besides 13-bit exponent
arithmetic. Reset clears the three
valid flags; every datapath register has an enable (the request's valid, qualified by the
operation class so that the conversion registers hold still during other operations) and no
reset. The enables of the non-conversion results, the output register and the conversion
slices' stage registers are clock gates (``pip_icg``, one per register bank, opened by
``i_scan_en``; :doc:`cluster`, "Register bank clock gates").

Elements and layout
-------------------

Element e of a word at width W is bits ``[e*W +: W]``. Per operation and ``sew``:

=============================== ===== ========================= ============================
operations                      sew   source element e          result element e
=============================== ===== ========================= ============================
single-width                    2     ``a[32e +: 32]``          ``data[32e +: 32]``
single-width                    3     ``a``                     ``data``
FP_WCVT_F_XU, FP_WCVT_F_X       2     ``a[16e +: 16]`` (int16)  ``data[32e +: 32]`` (FP32)
FP_WCVT_*                       3     ``a[31:0]`` (FP32, int32) ``data`` (FP64, int64)
FP_NCVT_XU_F .. FP_NCVT_RTZ_X_F 2     ``a[32e +: 32]`` (FP32)   ``data[16e +: 16]`` (int16)
FP_NCVT_*                       3     ``a`` (FP64, int64)       ``data[31:0]`` (FP32, int32)
=============================== ===== ========================= ============================

``sew`` is the destination width of widening and the source width of narrowing operations;
``eact[e]`` and ``ebit[e]`` belong to element e at that width. Narrowing results leave
``data[63:32]`` zero. The following combinations need an FP16 format and are not implemented
(an assertion flags them): ``FP_WCVT_XU_F`` .. ``FP_WCVT_RTZ_X_F`` and ``FP_WCVT_F_F`` at
``sew`` = 2, ``FP_NCVT_F_XU``, ``FP_NCVT_F_X``, ``FP_NCVT_F_F`` and ``FP_NCVT_ROD_F_F`` at
``sew`` = 2; the decoder makes those instructions illegal. ``sew`` < 2 is never sent.

``fflags`` is the OR over the elements with ``eact[e]`` = 1 (slots past the word's last element
are ignored); inactive elements raise nothing and their data is don't-care. ``o_rsp.ebit[e]``
is the compare result of element e for FP_MEQ .. FP_MGE (slots past the last element zero)
and 0 for every other operation.

Operations
----------

References: RISC-V "V" Vector Extension 1.0 (V, by section), the RISC-V unprivileged ISA
"F" and "D" extension chapters (F), IEEE 754-2019 (IEEE). a, b are elements of ``a`` and ``b``
at the element width.

=================== ======================================================= ====== ==========
op                  result                                                  flags  reference
=================== ======================================================= ====== ==========
FP_MIN, FP_MAX      minimumNumber / maximumNumber of a, b (below)           NV     V 13.11
FP_SGNJ             magnitude of a, sign of b                               none   V 13.12
FP_SGNJN            magnitude of a, inverted sign of b                      none   V 13.12
FP_SGNJX            magnitude of a, sign(a) xor sign(b)                     none   V 13.12
FP_MEQ, FP_MNE      ebit: a == b, a != b (quiet)                            NV     V 13.13
FP_MLT, FP_MLE      ebit: a < b, a <= b (signalling)                        NV     V 13.13
FP_MGT, FP_MGE      ebit: a > b, a >= b (signalling)                        NV     V 13.13
FP_CLASS            10-bit fclass mask in the low bits of the element       none   V 13.14, F
FP_MERGE            ``ebit[e] ? b : a`` (vfmerge; vfmv.v.f with ebit ones)  none   V 13.15
FP_MV_SF            b (vfmv.s.f)                                            none   V 16.2
FP_RSQRT7           estimate of 1/sqrt(a) (below)                           NV DZ  V 13.9
FP_REC7             estimate of 1/a (below)                                 all    V 13.10
                                                                            but UF
FP_CVT_*            FP <-> integer at SEW                                   below  V 13.17
FP_WCVT_*           widening conversions                                    below  V 13.18
FP_NCVT_*           narrowing conversions; ROD rounds to odd                below  V 13.19
=================== ======================================================= ====== ==========

Min/max (IEEE 754-2019, section 9.6): -0 is below +0. If exactly one operand is a NaN the
result is the other operand; if both are NaNs it is the canonical NaN. NV is raised when
either operand is a signalling NaN, even when the result is the other operand.

Compares: unordered (either operand a NaN) gives 0 for MEQ, MLT, MLE, MGT, MGE and 1 for MNE;
+0 and -0 are equal. MEQ and MNE raise NV only for a signalling NaN operand, MLT, MLE, MGT and
MGE for any NaN operand (F, section "Single-Precision Floating-Point Compare Instructions").

Classify (F, section "Single-Precision Floating-Point Classify Instruction"): exactly one bit
of bit 0 -infinity, 1 negative normal, 2 negative subnormal, 3 -0, 4 +0, 5 positive
subnormal, 6 positive normal, 7 +infinity, 8 signalling NaN, 9 quiet NaN; the other bits of
the element are 0.

NaN results of every operation are the canonical NaN (``0x7fc00000``, ``0x7ff8000000000000``);
no payload propagates.

Conversions
-----------

Rounding mode: ``frm`` (RNE 0, RTZ 1, RDN 2, RUP 3, RMM 4); the RTZ forms use RTZ whatever
``frm`` holds, FP_NCVT_ROD_F_F rounds to odd (truncate, then set the least significant bit if
the result is inexact). Subnormal inputs and outputs are handled in full. NX is raised for
every inexact finite result.

Float to integer (``FP_CVT_XU_F`` .. ``FP_CVT_RTZ_X_F``, ``FP_WCVT_XU_F`` .. ``FP_WCVT_RTZ_X_F``,
``FP_NCVT_XU_F`` .. ``FP_NCVT_RTZ_X_F``): the value is rounded to an integer in the rounding
mode, then checked against the destination range (F, section "Single-Precision
Floating-Point Conversion and Move Instructions"):

=========================== ===================== ===================== =====
input                       signed result (n bit) unsigned result       flags
=========================== ===================== ===================== =====
rounded value in range      the value             the value             NX if
                                                                        inexact
rounded above the range     2^(n-1) - 1           2^n - 1               NV
rounded below the range     -2^(n-1)              0                     NV
+infinity                   2^(n-1) - 1           2^n - 1               NV
-infinity                   -2^(n-1)              0                     NV
NaN (quiet or signalling)   2^(n-1) - 1           2^n - 1               NV
+0, -0                      0                     0                     none
=========================== ===================== ===================== =====

For the unsigned forms "below the range" is any negative value that does not round to 0;
a negative value that rounds to 0 (for example -0.3 in RTZ, RNE or RUP) gives 0 with NX only.
n is 32 or 64 (single width), 64 (widening from FP32), 16 (narrowing from FP32) or 32
(narrowing from FP64).

Integer to float (``FP_CVT_F_XU``, ``FP_CVT_F_X``, ``FP_WCVT_F_XU``, ``FP_WCVT_F_X``,
``FP_NCVT_F_XU``, ``FP_NCVT_F_X``): rounded in the rounding mode, NX if inexact. Zero gives +0.
The widening forms (int16 to FP32, int32 to FP64) are always exact; no conversion from an
integer overflows or underflows.

FP32 to FP64 (``FP_WCVT_F_F``): exact (subnormal FP32 inputs become normal FP64 values); a NaN
gives the canonical NaN, NV if it was signalling; infinities and zeros keep their sign.

FP64 to FP32 (``FP_NCVT_F_F``, ``FP_NCVT_ROD_F_F``):

=========================== ============================================= =============
input                       result                                        flags
=========================== ============================================= =============
NaN                         canonical NaN                                 NV if
                                                                          signalling
+-infinity, +-0             same value in FP32                            none
finite, rounds above the    +-infinity (RNE, RMM, RDN for negative, RUP   OF NX
FP32 range                  for positive), else +-largest finite (RTZ,
                            RDN positive, RUP negative, round to odd)
finite, tiny and inexact    rounded subnormal (or 2^-126 if it rounds up  UF NX
                            to the normal range)
other finite                rounded value                                 NX if inexact
=========================== ============================================= =============

Tininess is detected after rounding (F, section "Floating-Point Control and Status Register";
IEEE 754-2008, section 7.5): a result below 2^-126 before rounding is tiny unless its
exponent is -127 and rounding its 24-bit significand with an unbounded exponent reaches
2^-126. UF is raised only for a tiny and inexact result. An FP64 subnormal input is far below
the FP32 range and gives 0 or the smallest FP32 subnormal by rounding, with UF and NX.

Estimates
---------

vfrec7 (FP_REC7, V section 13.10):

=================================== ================================== ======
input                               result                             flags
=================================== ================================== ======
NaN                                 canonical NaN                      NV if
                                                                       signalling
+-infinity                          +-0                                none
+-0                                 +-infinity                         DZ
subnormal with more than one        +-infinity (RNE, RMM, RDN          OF NX
leading zero in the fraction        negative, RUP positive), else
(magnitude below 2^-(bias+1))       +-largest finite (RTZ, RDN
                                    positive, RUP negative)
other finite                        the estimate below                 none
=================================== ================================== ======

The estimate: the input is normalized (a subnormal's exponent goes to 0 or -1), the 7
fraction bits after the leading one index the table, the table gives the 7 fraction bits
after the leading one of the result and the rest of the fraction is 0; the result exponent
is ``2*bias - 1 - exponent``. A result exponent of 0 or -1 makes a subnormal result: the
significand with its leading one is shifted right by one or two bit positions and the
exponent field is 0.

vfrsqrt7 (FP_RSQRT7, V section 13.9): NaN gives the canonical NaN (NV if signalling); -0 and +0
give -infinity and +infinity with DZ; any other negative input (including -infinity) gives the
canonical NaN with NV; +infinity gives +0; other positive inputs give the estimate: the
normalized input's exponent bit 0 and the 6 fraction bits after the leading one index the
table, the result exponent is ``(3*bias - 1 - exponent) / 2`` and every result is normal. The
result does not depend on ``frm``.

The two tables are the specification's common-case lookup tables, held as constant arrays
in ``pip_fpmisc_est``.

Implementation notes
--------------------

* Element 0 has a conversion element for every format (``pip_fpmisc_cvt``, ``ELEM64`` = 1);
  element 1 exists at ``sew`` = 2 only and its conversion element (``ELEM64`` = 0) forces its
  controls to 32-bit formats and keeps its magnitudes in the upper half of the 64-bit
  datapath, so that synthesis removes the 64-bit paths. At ``sew`` = 3 element 1's registers
  are not loaded.
* A conversion element represents a finite source as ``mag * 2^(exp - 63)`` with a 64-bit
  magnitude: an FP significand with its hidden bit at bit 63 (0 for a subnormal), or an
  integer's two's complement magnitude with ``exp`` = 63 (31 in element 1). Integer
  destinations (and FP64 to FP32 results below the normal range) take the right-shift path:
  ``mag >> rsh`` with ``rsh`` = ``63 - exp`` (or ``-126 - exp``), clamped at 64 with every
  bit sticky beyond; the guard and sticky bits come from masks decoded from ``rsh`` in parallel
  with the shifter. Float destinations from integers and FP32, and the estimates, take the
  left path: a 64-bit leading-zero count and a normalizing shift.
* Float results round at a fixed position of the 64-bit word (bit 40 for FP32, bit 11 for
  FP64); a rounding carry adds one to the precomputed biased exponent, and a result whose
  hidden bit stays 0 is subnormal (exponent field 0).
* Integer results use one adder for rounding and sign: ``(w xor s) + (s xor inc)``, since
  ``-(w + inc) = ~w + 1 - inc``; the range checks read the bits of ``w`` and the increment in
  parallel with the adder.
* Overflow of FP64 to FP32 is known in stage 1 (exponent above 127) except for exponent 127,
  where it depends on the rounding carry.

Assertions
----------

``pip_fpmisc``: request valid known; operation and ``sew`` implemented; ``a_ext`` = 1 exactly for
the widening conversions; no compare bit in slots 2..7; ``vxsat`` = 0. ``pip_fpmisc_cvt``: right
shift at most 64; the normalizing shift leaves bit 63 set for a non-zero magnitude; round to
odd only from FP64 to FP32; no 64-bit format in element 1.

Synthesis
---------

``make synth SYN_TOP=pip_fpmisc`` for both configurations (the flow's synthesis and timing
without placement or wire parasitics; the unit is the same in both): 10,120 cells, 1,164 um^2.
Slow corner, 2 ns: worst setup slack 344 ps (input port to a stage 1 register, with the flow's
input delay budget), register-to-register slack 1,004 ps, worst hold slack 49 ps. Fast
corner: worst setup slack 766 ps, worst hold slack 0 ps (no hold repair before placement).

Status
------

Run on the unit (the harnesses of the second and third item are outside the repository):

* Verilator ``-Wall`` and slang lint of ``pip_fpmisc`` on both configurations (explicit file
  lists), Verible format, Yosys elaboration of the unit (no latch, asynchronous register,
  loop, undriven or multiply driven net) and ``make elab`` of both configurations.
* A Verilator harness of the unit against the reference model's FP functions
  (``fp::min``, ``fp::max``, ``fp::eq``, ``fp::lt``, ``fp::le``, ``fp::classify``, ``fp::cvt_f2i``,
  ``fp::cvt_i2f``, ``fp::cvt_f2f``, ``fp::rec7``, ``fp::rsqrt7``): a directed pass of every
  operation at both widths and all five rounding modes over corner operands (zeros, infinities,
  quiet and signalling NaNs, subnormal and normal range ends, integer range ends with and
  without fractions, the FP32 overflow and tininess boundaries, integer rounding ties; 181,228
  requests, one element active at a time at SEW 32), then random operations, operands, active
  elements and bubbles with reset under traffic, from random initial state with assertions on.
  Six seeds (four Edge-DSP, two Sensor-Hub) of about 606,000 results each, data, compare bits
  and flags of the active elements checked every cycle: no mismatch. Ten planted faults
  (two in the underflow-after-rounding logic, signed saturation with a rounding carry, the
  RMM increment, a compare, an estimate-table entry, the sticky mask, the active-element flag
  mask, the integer magnitude, element 1's integer exponent) were each detected.
* The single-element conversion results of four of these runs (flags and, without NV,
  values; FP32 to int16 and round to odd excluded) were compared with Berkeley SoftFloat
  (softfloatpy, tininess after rounding): about 524,000 results (the directed part repeated in
  each), no difference.
* The unit bench ``dv/tests/fpmisc`` (written from this document) as it stood when the unit
  was finished: ``python3 dv/run_tests.py --bench fpmisc``, tests short,
  corner and long_random at both configurations, 6 passed, 0 failed.

Not run here: the unit inside the cluster lane and at the top level; layout and gate-level
simulation.
