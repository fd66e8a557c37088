Integer multiplier (pip_imul)
=============================

``pip_imul`` is the partitioned integer multiplier of one lane of the shared arithmetic cluster
(:doc:`cluster`). ``pip_cluster_lane`` instantiates it once per lane behind the ARITH1 channel;
in lane 0 it also executes the host's scalar MUL, MULH, MULHSU and MULHU (and their ``word``
forms at ``sew`` = 2) in the slots the scalar port takes. It processes a full 64-bit lane word
per cycle at every element width: 8 x 8, 4 x 16, 2 x 32 or 1 x 64 bits.

Files: ``rtl/cluster/pip_imul.sv`` (operation decode, operand select and widening, pipeline
registers), ``pip_imul_booth.sv`` (Booth recoding and partial-product rows),
``pip_imul_tree.sv`` (carry-save tree, instantiated in stage 1 and in stage 2),
``pip_imul_segadd.sv`` (segment sums of the carry-propagate add), ``pip_imul_fmt.sv``
(segment carries, element select, vsmul rounding and saturation). File list
``rtl/cluster/imul.f``, included by ``rtl/cluster/cluster.f``. Bus types in
``rtl/pkg/pip_valu_pkg.sv``, operation codes ``pip_pkg::pip_mul_op_e``.

Ports
-----

=========== ===== ============================== ===============================================
port        dir   type                           meaning
=========== ===== ============================== ===============================================
i_clk       in    logic                          clock
i_rst_n     in    logic                          synchronous reset, active low (valid bits only)
i_scan_en   in    logic                          scan shift: the stage clock gates open (default 0)
i_req       in    pip_valu_pkg::pip_fu_req_t     micro-op of this lane (MUL_MUL .. MUL_SMUL)
o_rsp       out   pip_valu_pkg::pip_fu_rsp_t     result, registered, 3 cycles after the request
=========== ===== ============================== ===============================================

The fields are specified in :doc:`seq` ("Functional-unit buses"). The unit uses ``valid``,
``op``, ``sew``, ``a_ext``, ``b_ext``, ``a``, ``b``, ``c``, ``eact`` and ``vxrm``; ``ebit``,
``ebase`` and ``frm`` are ignored. ``o_rsp.ebit`` and ``o_rsp.fflags`` are always 0;
``o_rsp.vxsat`` has one bit per element slot, set only for a saturated active element of
MUL_SMUL. Inactive elements are computed like active ones (their data is don't-care for the
sequencer) and never set vxsat.

Operations
----------

Let ``s = i_req.sew``, ``W = 8 << s``, ``n = 8 >> s`` elements per word, element e at bits
``[e*W +: W]``; ``u(v)`` and ``s(v)`` read an element as unsigned or signed. Widening forms
have ``a_ext = 1`` and ``b_ext = 1``: ``a[31:0]`` and ``b[31:0]`` hold n source elements of W/2
bits, extended to W bits as the table says, and ``c`` holds the W-bit accumulator. Every
result is taken modulo 2^W except where the table says otherwise.

=========== ================================================ =========== ==============
op          result element e                                 extension   RVV 1.0
=========== ================================================ =========== ==============
MUL         a * b (low W bits)                                           11.10
MULH        (s(a) * s(b)) >> W                                           11.10
MULHU       (u(a) * u(b)) >> W                                           11.10
MULHSU      (s(a) * u(b)) >> W                                           11.10
WMUL        a * b                                            a, b signed 11.12
WMULU       a * b                                            unsigned    11.12
WMULSU      a * b                                            a signed    11.12
MACC        c + a * b                                                    11.13
NMSAC       c - a * b                                                    11.13
MADD        a + b * c                                                    11.13
NMSUB       a - b * c                                                    11.13
WMACC       c + a * b                                        a, b signed 11.14
WMACCU      c + a * b                                        unsigned    11.14
WMACCSU     c + a * b (signed b x unsigned a)                b signed    11.14
WMACCUS     c + a * b (unsigned b x signed a)                a signed    11.14
SMUL        clip(roundoff(s(a) * s(b), W - 1)); vxsat                    12.3
=========== ================================================ =========== ==============

``roundoff`` is the fixed-point rounding of RISC-V "V" Vector Extension 1.0, section 3.8
(see :doc:`valu`, "Fixed point"); ``clip`` saturates to ``[-2^(W-1), 2^(W-1) - 1]``. The
section numbers are those of RISC-V "V" Vector Extension 1.0. Widening forms are legal at
``s`` = 1, 2, 3 only.

Pipeline
--------

Fixed latency 3, fully pipelined, never stalls: ``i_req.valid`` in cycle t gives
``o_rsp.valid`` in cycle t+3 with that micro-op's result; one micro-op is accepted every cycle.
Reset clears the three valid flags; every datapath register has the valid of its stage as
enable and no reset. The enable is a clock gate per stage (``pip_icg``, opened by the input
``i_scan_en``, which is 0 when not connected; :doc:`cluster`, "Register bank clock gates").

======= ================================================================ ====================
stage   logic                                                            registered
======= ================================================================ ====================
1       operation decode; widening extension of a and b; selection of    the 750 columns of
        the multiplicand (a or c) and the addend (c, a, rounding         the 8 rows that can
        constant or 0); radix-4 Booth recoding of b; 34 partial-product  be set, controls,
        rows; 4 levels of 3:2 counters (34 -> 23 -> 16 -> 11 -> 8 rows)  vsmul saturation
2       4 levels of 3:2 counters (8 -> 6 -> 4 -> 3 -> 2 rows); eight     8 x 2 segment sums
        16-bit segment adds, each with carry-in 0 and with carry-in 1    and carry-outs
3       carries between the segments (7 AND-OR gates deep), segment      result word, vxsat
        select, element extraction (low half, high half, vsmul bits),
        vsmul rounding fix-up and saturation, vxsat
======= ================================================================ ====================

Stage 1 holds the Booth selection (about ten gate levels from ``i_req`` including the fan-out
of the digit controls to 66 bits) and eight XOR delays; stage 2 eight XOR delays and a 16-bit
add; stage 3 the segment carry chain and three to four multiplexer levels. No stage has more
than one 64-bit add's worth of logic. The tree split is set by two local parameters of
``pip_imul`` (``S1_LEVELS``, ``S2_LEVELS``) and can be moved by one level if synthesis shows
one stage short of slack.

Per-SEW partitioning
--------------------

**Product frame.** The partial products live in a 128-bit frame in which element e's 2W-bit
product occupies columns ``[2We, 2We + 2W)``, its *region*. This is where the diagonal block of
a full 64 x 64 multiplication puts it: multiplicand bit k times a digit at multiplier bit 2i
lands in column ``2i + k``, so the rows of every element width share one set of columns and
only the masks change with ``s``. A region is always a whole number of 16-bit segments.

**Booth digits.** The multiplier ``y`` (``b``, widened when ``b_ext``) is recoded into 32
radix-4 digits ``d_i = -2 y[2i+1] + y[2i] + y[2i-1]`` in {-2 .. 2}, each encoded as
(magnitude 1, magnitude 2, negative). At a digit that starts an element (``2i`` a multiple of W)
``y[2i-1]`` is replaced by 0, so no digit reads bits of the element below; the top digit of
an element reads the element's sign bit, so the recoding treats ``y`` as signed.

**Rows.** Row i (digit i, element e = 2i / W) selects ``d_i`` times the multiplicand element
``x_e`` taken as W+1 bits (extension bit ``x[We+W-1]`` for signed products, 0 for unsigned
ones): the W+1 value bits are the multiplicand bits ``[We, We+W)`` plus the extension bit,
shifted by one for magnitude 2, masked to the element and inverted for a negative digit. The row's
field spans multiplicand columns ``[We, We+W+1]`` and is placed at column 2i. A negative digit
adds 1 at the row's lowest column (two's complement); this bit is placed in row i+1, whose
field starts two or more columns higher, and digit 31's in the constant row.

**Sign extension.** Row j of a region (its sign bit at region column ``m = 2j + W + 1``) has
its sign bit inverted; since ``-s * 2^m = !s * 2^m - 2^m``, the constants ``-2^m`` of all W/2
rows of a region add to one constant per region, modulo 2^(2W). The constant row carries this
value in every region, one per element width (a constant table selected by ``s``).

**Unsigned multiplier.** The recoding treats ``y`` as signed; an unsigned multiplier element
has the extra value ``y[W-1] * 2^W``, so for MULHU and MULHSU the addend row carries
``y[W-1] ? x_e : 0`` in the high half of each region (modulo 2^(2W) only the multiplicand's low
W bits matter there, whatever its sign).

**Addend and negation.** The addend row carries the W-bit addend of each element in the low
half of its region: ``c`` for MACC, NMSAC and the widening multiply-adds, ``a`` for MADD and
NMSUB (whose product is ``b * c``: multiplicand ``c``), ``2^(W-2)`` for vsmul with rnu or rne,
0 otherwise. NMSAC and NMSUB invert the sign of every digit, which makes the rows sum to
``z - x * y``; those operations only use the low half of a region, where the unsigned
correction (high half) does not reach, so the correction row stays off for them. Only the high
products (MULH, MULHU, MULHSU) and vsmul depend on the signedness of the operands; the low
products and multiply-adds are the same modulo 2^W for every signedness, and the widening forms
get theirs from the extension.

**Tree and boundaries.** The 34 rows (32 digit rows, addend row, constant row) are reduced by
3:2 counters over whole rows, the carry row shifted by one column. The carry into the first
column of every region but the first is dropped (a kill mask selected by ``s``: columns 16, 32,
.., 112 at ``s`` = 0; 32, 64, 96 at 1; 64 at 2; none at 3), so each region keeps its own sum
modulo 2^(2W). The carry-propagate add works on eight 16-bit segments: stage 2 adds each
segment with carry-in 0 and 1, stage 3 ripples the segment carry-outs and selects, with no
carry into the first segment of a region (segments 0..7 at ``s`` = 0; 0, 2, 4, 6 at 1; 0, 4 at
2; 0 at 3).

**Constant columns.** A digit row can set only 68 columns (from column ``2i - 2``: the
negation bit of digit i-1, the field of 66 columns), whatever the element width; the addend and
constant rows cover the frame. ``pip_imul_booth`` passes each digit row on as these 68 columns
only (``o_dig``), and ``pip_imul_tree`` takes a mask of the columns each input row can set
(parameter ``LIVE``) and treats the others as zero. Synthesis keeps the tree and the partial
products as separate modules (``SYNTH_MINIMUM_KEEP_SIZE``, :doc:`syn`) and cannot see constant
columns across the boundary: without the mask every counter of the whole 128-column rows is
built. ``pip_imul`` computes the mask of the stage-1 rows from the same rule (a sum row can set
the columns of its three rows, a carry row the columns where two of them meet, one up): 750 of
the 1,024 columns, the only ones with a register; the rest feed the stage-2 tree as zero.
``pip_imul_booth`` computes each digit row's field straight into ``o_dig`` (no named copy of
it, which the flow buffers at the output port). The unit-level figures below predate these
changes; the lane's figures after them are in :doc:`cluster` ("Area of the lane").

**Result.** Element e of the result is bits ``[2We, 2We+W)`` of the frame (low products,
multiply-adds, widening forms), ``[2We+W, 2We+2W)`` (MULH, MULHU, MULHSU), or
``[2We+W-1, 2We+2W-1)`` for vsmul, packed at ``[We, We+W)``.

Rounding and saturation of vsmul
--------------------------------

vsmul computes ``roundoff(s(a) * s(b), W - 1)`` and clips it to W bits (RISC-V "V" Vector
Extension 1.0, section 12.3). With ``p`` the 2W-bit product, ``l = p[W-1]``, guard
``g = p[W-2]`` and sticky ``t = (p[W-3:0] != 0)``:

* rnu (0): ``2^(W-2)`` is added in the tree; the result is ``(p + 2^(W-2)) >> (W-1)``, which is
  ``(p >> (W-1)) + g``.
* rne (1): the same constant is added; on a tie (``g = 1``, ``t = 0``) the frame's bits
  ``[W-2:0]`` are all zero after the addition, and the result's least significant bit is
  cleared. On a tie rne rounds to even: with ``l = 1`` the rnu result ``q + 1`` is already even,
  with ``l = 0`` clearing the bit gives ``q``. Off a tie, rne and rnu agree.
* rdn (2): no constant; the result is ``p >> (W-1)``.
* rod (3): no constant; the result's least significant bit is ORed with ``g | t`` (any of the
  frame's bits ``[W-2:0]`` set), which is ``!l & (g | t)`` added to ``p >> (W-1)``.

The rounded value always fits in W signed bits except for ``(-2^(W-1)) * (-2^(W-1)) = 2^(2W-2)``
(the largest other product, ``2^(2W-2) - 2^(W-1)``, plus ``2^(W-2)`` stays below ``2^(2W-2)``).
Stage 1 detects that operand pair per element (both elements equal to ``-2^(W-1)``); the
element's result is then ``2^(W-1) - 1`` and its vxsat bit is set when the element is active.

Assertions
----------

Concurrent, in ``pip_imul`` (not under ``SYNTHESIS``): request valid never unknown; operation
code at most MUL_SMUL; widening operations with ``a_ext = 1``, ``b_ext = 1`` and ``s > 0``,
single-width ones with ``a_ext = 0``, ``b_ext = 0``; no active element in a slot past the last
element; every request gives a response 3 cycles later and every response had a request 3
cycles earlier; saturation only for vsmul and one result kind per micro-op (stage 2).
Immediate, in the combinational submodules (true for any input): each Booth digit selects at
most one magnitude (``pip_imul_booth``); the tree's output rows have the same partitioned sum as
its input rows, carries into kill columns dropped (``pip_imul_tree``); a segment that carries
out with carry-in 0 also does with carry-in 1 (``pip_imul_segadd``); no carry enters the first
segment of a region (``pip_imul_fmt``).

Synthesis
---------

Unit-level synthesis with the project's flow settings (``syn/common.mk``, Sensor-Hub
configuration; file list restricted to the packages and the five files of this unit, top
``pip_imul``) and the post-synthesis timing script ``syn/synth_timing.tcl``, before placement
(cell delays into pin loads, no wire parasitics, ideal clock):

=============================== ===========================================================
figure                          value
=============================== ===========================================================
cells                           23,990, of which 1,010 flops; area 3,068 um^2
stage 1 (input to register)     worst setup slack 186 ps at the slow corner with the SDC's
                                800 ps input delay on ``i_req`` (about 0.95 ns of logic);
                                path from ``i_req`` to the stage-1 tree rows
stage 2 (register to register)  882 ps at the slow corner (ends at the segment sums)
stage 3 (register to register)  1,014 ps at the slow corner (ends at the result word)
fast corner                     worst setup slack 685 ps; hold 0 ps before clock-tree
                                synthesis (informative only)
=============================== ===========================================================

The unit does not depend on the configuration (``ebase``, whose width does, is not used), so
Edge-DSP's four instances are the same. Inside ``pip_top`` the request comes from the
sequencer's lane request registers through ``pip_cluster_lane``'s routing, so stage 1 has more
than the 1,150 ps the unit-level SDC leaves it. The slack after placement is not known.

What was run
------------

* Lint: Verilator 5.052 ``--lint-only -Wall`` and slang (``-f lint/slang.f``) with
  ``pip_imul`` as top over the packages and ``rtl/cluster/imul.f``, and with ``pip_top`` over
  the whole design, both configurations: no warning. Verible format check of the five files:
  clean.
* Elaboration: Yosys ``read_slang`` of ``pip_imul`` alone with the checks of ``make elab``
  (no latch, no asynchronous reset, ``check -assert``, no undriven net), and ``make elab`` of
  the whole design on both configurations: clean.
* Unit bench ``dv/tests/imul`` (written from the specification, independently of the RTL,
  against the reference model over DPI): its four tests (short, long, reset, full_rate) pass
  on both configurations; the long test checks 203,105 micro-ops on Edge-DSP.
* A private smoke check outside the repository (a random stimulus bench and an element-wise
  C++ implementation of the table above, written independently of the RTL): every operation at
  every legal element width, all vxrm values, corner operands (0, all ones, ``-2^(W-1)``,
  ``2^(W-1) - 1``, 1, ``2^(W-2)``), random eact, 10% idle cycles, resets under traffic, random
  initial state and assertions on; 180,000 responses on Edge-DSP and 90,000 on Sensor-Hub
  matched. Five planted faults (rne tie rule, digit start at element boundaries, kill mask of
  the tree, WMACCSU signedness, segment carry at a region start) were each detected, by the
  comparison or by an assertion.
* Synthesis and post-synthesis timing of the unit alone (above).

Not run: placement and routing of the unit; the top-level tests with multiply instructions.
