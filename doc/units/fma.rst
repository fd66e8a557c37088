Fused multiply-add unit (pip_fma)
=================================

``pip_fma`` is the floating-point fused multiply-add unit of one lane of the shared arithmetic
cluster (:doc:`cluster`). ``pip_cluster_lane`` instantiates it once per lane behind the ARITH2
channel; in lane 0 it also executes the host's scalar FADD, FSUB, FMUL and the four fused
forms in the slots the scalar port takes, and the permute unit owns one more for FP
reductions (:doc:`perm`). Per cycle it computes one binary64 or two binary32 fused
multiply-adds with a single rounding, all five RISC-V rounding modes, subnormal inputs and
outputs, in a fixed 5-cycle pipeline that never stalls.

Files: ``rtl/cluster/pip_fma.sv`` (operation decode, element split, response),
``pip_fma_core.sv`` (one element: the five stages and their registers),
``pip_fma_operands.sv`` (unpacking, operand roles, signs, special results),
``pip_fma_unpack.sv`` (one operand), ``pip_fma_booth.sv`` (radix-4 Booth partial products),
``pip_fma_csa.sv`` (3:2 carry-save tree), ``pip_fma_align.sv`` (addend alignment),
``pip_fma_cpa.sv`` (compound carry-propagate adder, magnitude select), ``pip_fma_norm.sv``
(limited normalization), ``pip_fma_round.sv`` (rounding, packing, flags). File list
``rtl/cluster/fma.f``, included by ``rtl/cluster/cluster.f``; it uses ``pip_lzc`` from
``rtl/common``. Bus types in ``rtl/pkg/pip_valu_pkg.sv``, operation codes
``pip_pkg::pip_fp_op_e``.

Ports
-----

=========== ===== ============================== ===============================================
port        dir   type                           meaning
=========== ===== ============================== ===============================================
i_clk       in    logic                          clock
i_rst_n     in    logic                          synchronous reset, active low (valid bits only)
i_scan_en   in    logic                          scan shift: the stage clock gates open (default 0)
i_req       in    pip_valu_pkg::pip_fu_req_t     micro-op of this lane (FP_ADD .. FP_WNMSAC)
o_rsp       out   pip_valu_pkg::pip_fu_rsp_t     result, registered, 5 cycles after the request
=========== ===== ============================== ===============================================

The fields are specified in :doc:`seq` ("Functional-unit buses"). The unit uses ``valid``,
``op``, ``sew``, ``a_ext``, ``b_ext``, ``a``, ``b``, ``c``, ``eact`` and ``frm``; ``ebit``,
``ebase`` and ``vxrm`` are ignored. ``o_rsp.ebit`` and ``o_rsp.vxsat`` are always 0.
``o_rsp.fflags`` is the OR of the flags of the active elements, {NV, DZ, OF, UF, NX} in bits 4
to 0 (DZ is never set). Inactive elements raise no flag; their result bits are don't-care.

Timing: ``i_req.valid`` in cycle t gives ``o_rsp.valid`` in cycle t+5 with that micro-op's
result, one micro-op per cycle, also when no element is active. Reset clears the valid
flags only; every datapath register loads when its stage holds a valid element and has no
reset. In each core the load enable is a clock gate per stage (``pip_icg``, opened by
``i_scan_en``; :doc:`cluster`, "Register bank clock gates").

Operations
----------

Operand roles as the sequencer delivers them: ``a`` = vs2, ``b`` = vs1 or the scalar, ``c`` =
vd. Every operation is computed as ``x * y + z`` with one rounding, with multiplier
``x = b`` always, the multiplicand ``y`` and the addend ``z`` by operation, and the product
and the addend negated on request. The additions use ``y = 1.0`` (``b * 1.0`` is exact, also
for infinities, NaNs and signed zeros), the products use no addend: a zero whose sign is the
product's, so that a zero product keeps its sign in every rounding mode (a product plus -0
would turn +0 * x into -0 in RDN, and plus +0 would turn -0 into +0).

============ ========================= ======= ====== ===== ============================
op           result                    y       z      neg   RVV 1.0 section
============ ========================= ======= ====== ===== ============================
FP_ADD       a + b                     1.0     a            13.2
FP_SUB       a - b                     1.0     a      p     13.2
FP_RSUB      b - a                     1.0     a      z     13.2
FP_MUL       a * b                     a       none         13.4
FP_MADD      +(b * c) + a              c       a            13.6
FP_NMADD     -(b * c) - a              c       a      p z   13.6
FP_MSUB      +(b * c) - a              c       a      z     13.6
FP_NMSUB     -(b * c) + a              c       a      p     13.6
FP_MACC      +(b * a) + c              a       c            13.6
FP_NMACC     -(b * a) - c              a       c      p z   13.6
FP_MSAC      +(b * a) - c              a       c      z     13.6
FP_NMSAC     -(b * a) + c              a       c      p     13.6
FP_WADD      a + b (widening)          1.0     a            13.3
FP_WSUB      a - b (widening)          1.0     a      p     13.3
FP_WMUL      a * b (widening)          a       none         13.5
FP_WMACC     +(b * a) + c (widening)   a       c            13.7
FP_WNMACC    -(b * a) - c (widening)   a       c      p z   13.7
FP_WMSAC     +(b * a) - c (widening)   a       c      z     13.7
FP_WNMSAC    -(b * a) + c (widening)   a       c      p     13.7
============ ========================= ======= ====== ===== ============================

(Sections of RISC-V "V" Vector Extension 1.0. "neg": p negates the product, z the addend.)
The scalar port maps FMADD, FMSUB, FNMSUB and FNMADD to FP_MACC, FP_MSAC, FP_NMSAC and
FP_NMACC (:doc:`cluster`, "Scalar port").

Element formats:

* ``sew`` = 3: one binary64 element, bits [63:0].
* ``sew`` = 2: two binary32 elements, element e in bits ``[32e +: 32]`` of a, b, c and the
  result.
* Widening operations run at ``sew`` = 3 (the destination width). ``a_ext`` = 1 marks
  ``a[31:0]`` as a binary32 operand, ``b_ext`` = 1 marks ``b[31:0]``; both are converted
  exactly to binary64. ``a_ext`` = 0 with FP_WADD / FP_WSUB is the .wv/.wf form (a is
  binary64). ``c`` is always binary64. The conversion follows the extension bits at ``sew`` = 3
  for every operation; the sequencer sets them only for the widening forms.

Structure: two element cores
----------------------------

``pip_fma`` holds two instances of ``pip_fma_core``:

* a binary64 core (P = 53 significand bits, 11 exponent bits) that computes the binary64
  element, or binary32 element 0 at ``sew`` = 2. Its binary32 operands are converted exactly
  to its internal format and its result is rounded to binary32 precision and exponent range
  (``i_narrow``);
* a binary32 core (P = 24, 8 exponent bits) that computes element 1 at ``sew`` = 2 and is idle
  otherwise.

The alternative, one multiplier array split into two 24 x 24 products for binary32, would
save the binary32 core's multiplier but needs row masking in the Booth array and the tree,
a split carry-propagate adder, split normalization and rounding, and two exponent paths in
every stage anyway; the two-core form keeps every datapath one element wide, uses the same
RTL for both widths (parameters P and EXP_W), and lets the binary32 core stay idle (no
register loads) at ``sew`` = 3. A core's stage registers load only for an active element
(``eact``), so an inactive element costs no switching either.

Operands
--------

``pip_fma_unpack`` gives sign, biased exponent and P-bit significand with the hidden bit
(exponent field nonzero). Zeros and subnormals take exponent 1, so every finite operand is
``m * 2^(e - BIAS - (P - 1))``. Subnormals are not normalized: the datapath below is exact for
unnormalized significands. A binary32 operand of the binary64 core gets exponent
``e32 + 896`` and significand ``{hidden, f23, 29 zeros}``; a binary32 subnormal therefore keeps
up to 23 leading zeros in the 53-bit significand.

Sum window
----------

Let P be the core's precision, G = 2, and the window W = 3P + 6 bits (165 for binary64, 78
for binary32), bit 0 the least significant:

* The product ``mx * my`` (below 2^2P) occupies bits [2P + 1 : 2]; the window's bit 0 weighs
  ``2^(Ex + Ey - 2)``.
* The addend's leftmost position has its least significant bit at bit N_LOW = 2P + 4 (bits
  2P + 2 and 2P + 3 stay empty above the product) and its top bit at 3P + 3. It is shifted right by
  ``sh = ex + ey - ez - BIAS + P + 3`` (biased exponents) to its true position; bits shifted
  below bit 0 form the sticky bit. ``sh`` at or above 3P + 4 leaves only sticky bits.
* Bit 3P + 4 takes the carry of an addition; bit 3P + 5 is the sign bit of a subtraction.

An addend that belongs above the leftmost position (``sh`` < 0) is placed there, and the
window's scale follows the addend (exponent ``ez + 1`` for bit 3P + 4). The product is then
below 2^-2 of the addend's least significant bit, in the true and in the placed position, so
it only contributes a sticky bit and a borrow: for a normalized addend the result's rounding
position is at or above the addend's least significant bit minus one, so any product below
that gives the same rounded result. An unnormalized addend there is a binary64 subnormal (the
result then lies at the minimum exponent, where the rounding position is fixed at the
addend's least significant bit) or, in a binary32 computation of the binary64 core, a
converted binary32 subnormal, whose 29 padding bits keep the binary32 rounding position far
above the product. The one case where a converted binary32 subnormal is the addend of a
binary64 result, FP_WADD / FP_WSUB with ``a_ext`` = 1, has a binary32 product (``b * 1.0``)
of at least 2^-149, which is never that far below the addend. This is why the additions put
``b`` in the product and ``a`` in the addend: for the .wv/.wf forms the binary64 operand a is
the addend.

A zero product (a zero multiplier or multiplicand) also takes the addend's position and scale,
so the result is the addend itself, normalized and rounded (exactly) like any other sum; a
zero or absent addend takes the shift that leaves only sticky bits, and the product's scale.

When bits of the addend are shifted out (sticky), the product is more than four times the
addend: the product is at least 2^(P-1) units of its own least significant bit (one factor is
normal or the constant 1.0; two subnormal binary64 factors put the addend above the leftmost
position), while an addend whose least significant bit is below the window is below 2^(P-3)
of those units. The guard bits G = 2 below the product then hold the round bit even
when the product has only P significant bits and loses one more to a subtraction.

Pipeline
--------

============ ===================================================================================
stage        logic (cycle t + k - 1 for stage k; registers at its end)
============ ===================================================================================
1            operation decode (``pip_fma``); unpack of a, b, c with the binary32 conversion;
             multiplicand and addend select; signs, effective operation, special results; radix-4
             Booth recoding of the multiplier b, partial products (27 rows plus the
             sign-extension constant for binary64, 13 plus 1 for binary32); 5 (4) levels of 3:2
             counters down to 4 rows; exponent sums, alignment shift ``sh``, window scale
2            2 levels of 3:2 counters to 2 rows; addend alignment (right shift over
             N_LOW + 2P bits, sticky OR, inversion for a subtraction); one 3:2 level adding the
             addend's low N_LOW bits to the product rows; exponent candidates and the
             normalization limit
3            Kogge-Stone compound adder over the N_LOW = 2P + 4 low bits (sum and sum + 1 from
             one prefix tree); carry into the upper part and the upper part + 1; magnitude
             select (addition, subtraction with sticky bits, non-negative or negative difference);
             result sign
4            shift-limit marker, leading-zero count (the common ``pip_lzc`` in 64-bit chunks),
             left shift; exponent fields for the three rounding outcomes, overflow compare
5            sticky ORs, rounding decisions at the result precision and one bit lower (tininess),
             significand increment, packing, overflow and special results, flags
============ ===================================================================================

A Booth row can set only P + 4 columns (from column ``2i - 2``: the +1 of row i-1, a free
column, the value and the inverted sign bit), and the sign-extension constant is known when the
design is elaborated. ``pip_fma_booth`` passes each row on as these columns only (``o_dig``);
``pip_fma_core`` places them in the product frame and gives ``pip_fma_csa`` the mask of the
columns each row can set (parameter ``LIVE``) and the constant as the parameter ``K`` (a row
added after the input rows). Synthesis keeps the tree and the partial products as separate
modules (``SYNTH_MINIMUM_KEEP_SIZE``, :doc:`syn`) and cannot see constant columns across the
boundary; with the mask and the constant inside the tree it builds no counter that a constant
column leaves constant. The stage-1 rows have a register only in the columns they can set (a
sum row: the columns of its three rows; a carry row: where two of them meet, one up): 331 of
432 for binary64, 135 of 200 for binary32.

Effective subtraction and magnitude
-----------------------------------

Let M be the placed product and C the aligned addend. For an effective subtraction (product
and addend signs differ) C is inverted over the whole window, so ``Z0 = M + ~C = M - C - 1``.
The compound adder gives Z0 and ``Z1 = Z0 + 1 = M - C``. The low part is N_LOW bits; the tree
rows are exact only modulo 2^N_LOW, but M is below 2^(N_LOW - 2), so the carry into the upper
part is ``x[N_LOW-1] & ~T[N_LOW-1]`` (x: the addend's low part, T: the low sum), for T0 and
for T1.

* Addition: the magnitude is Z0 = M + C.
* Subtraction with sticky bits: with F (0 < F < 1) the addend's part below the window, the
  exact value is Z0 + (1 - F), so the magnitude is Z0 with the sticky bit set; the product is
  the larger operand.
* Subtraction without sticky bits: Z1 if its sign bit is clear, else ``~Z0 = C - M`` and the
  result takes the addend's sign.

Normalization and subnormal results
-----------------------------------

With E_top the biased exponent of window bit 3P + 4 and ``E_min`` the format's minimum
exponent (1, or 897 for a binary32 result of the binary64 core), the left shift is limited to
``lim = E_top - E_min``: a marker bit at position 3P + 4 - lim is ORed into the counted word
(not into the shifted one), so the count stops there and a result below 2^Emin keeps a zero
top bit at the minimum exponent, the subnormal encoding. ``lim`` < 0 happens only for a product
alone (zero or absent addend) below 2^(Emin - P - 2): the value is below half the smallest
subnormal, and the rounding stage sees zero kept bits, a zero round bit and a sticky bit.

Rounding
--------

The kept significand is the top P bits of the normalized word (24 bits for a binary32 result
of the binary64 core), the next bit is the round bit, and the rest with the alignment sticky bit
is the sticky bit. The increment follows ``frm`` (IEEE 754-2008, section 4.3): RNE
``g & (s | lsb)``, RTZ none, RDN ``sign & (g | s)``, RUP ``!sign & (g | s)``, RMM ``g``. The
exponent field is one of three candidates computed in stage 4 for a rounded significand of
``0.x`` (subnormal), ``1.x`` and ``10.0`` (carry out), so a subnormal that rounds up to the
smallest normal number gets exponent 1 and a carry-out increments the exponent without a
shift (the fraction is then zero).

* Overflow (exponent field at or above all ones): infinity in RNE and RMM and towards the
  rounding direction, else the largest finite number (IEEE 754-2008, section 7.4); OF and NX.
* Underflow: UF when the result is tiny after rounding and inexact (IEEE 754-2008, section
  7.5; RISC-V detects tininess after rounding). Tiny: the normalized word has a zero top bit
  (below 2^Emin) and rounding the same value with an unbounded exponent (one bit further down)
  does not reach 2^Emin.
* NX: round bit or sticky bit set (IEEE 754-2008, section 7.6).

Special cases
-------------

(IEEE 754-2008, sections 6.2, 6.3 and 7.2; RISC-V unprivileged ISA, "F" chapter, sections "NaN
Generation and Propagation" and "Single-Precision Floating-Point Computational
Instructions".)

* Any NaN operand, ``inf * 0``, or ``inf - inf`` (an infinite product and an infinite addend of
  the opposite effective sign): the canonical NaN (``0x7ff8000000000000``,
  ``0x7fc00000``).
* NV: a signalling NaN among the operands the operation uses (``c`` of an addition and the
  constant 1.0 do not count), ``inf * 0`` also when the addend is a quiet NaN (RISC-V), or
  ``inf - inf``. A binary32 signalling NaN in a widening operation raises NV once (its
  conversion is part of the operation).
* Infinite product or addend otherwise: that infinity, exact, no flag.
* Exact zero sum: the common sign when product and addend have the same sign (also both
  zeros), else +0, or -0 in RDN (IEEE 754-2008, section 6.3). This also covers ``x - x``, a
  zero product plus a zero addend, and the products' sign rule through the absent addend.
* Inactive elements: no flag, result don't-care.

Assertions
----------

Concurrent, not under ``SYNTHESIS``. ``pip_fma``: request valid never unknown; operation
code at most FP_WNMSAC; ``sew`` 2 or 3; ``frm`` at most 4 when an element is active; no
active element past the last slot; every request has a response 5 cycles later and every
response a request 5 cycles earlier. ``pip_fma_core``: valid and operation controls known;
one multiplicand and one addend source; no binary32 request to the binary32 core; alignment
shift at most N_LOW + P; no zero magnitude with sticky bits; an unnormalized finite result
only at the minimum exponent; latency 5.

Immediate, in the combinational submodules (true for any input): the Booth rows sum to the
product (``pip_fma_booth``); the tree keeps the sum of its rows modulo 2^WIDTH
(``pip_fma_csa``); the prefix tree's sums equal ``s + c`` and ``s + c + 1`` (``pip_fma_cpa``);
the normalization shift stops at the limit or at the leading one (``pip_fma_norm``); UF and
OF imply NX and never occur together, and the rounded significand never exceeds 2^P
(``pip_fma_round``); an operand has at most one class (``pip_fma_unpack``).

What was run
------------

* Lint: Verilator 5.052 ``--lint-only -Wall`` and slang (``-f lint/slang.f``) with ``pip_fma``
  as top over the packages, ``pip_lzc`` and ``rtl/cluster/fma.f``, both configurations: no
  warning. Verible format check of the ten files: clean.
* Elaboration: Yosys ``read_slang`` of ``pip_fma`` alone with the checks of ``make elab`` (no
  latch, no asynchronous reset, ``check -assert``, no undriven net), both configurations:
  clean.
* Smoke test during design (not part of the repository; the unit bench is written separately
  from this specification): a Verilator C++ harness drove ``pip_fma`` with random traffic
  (on average one idle cycle in ten, random ``eact``, random data on idle cycles), random
  initial state (``+verilator+rand+reset+2``) and assertions on, and compared every active
  element's result and the fflags with the reference model's ``fp::add``, ``fp::sub``,
  ``fp::mul``, ``fp::fma`` and ``fp::cvt_f2f`` combined as the model's vector execution
  combines them, and the response cycle (t+5). Operands were drawn by class (zeros,
  infinities, quiet and signalling NaNs, subnormals, smallest subnormals, powers of two,
  extreme significands, random fields) and as triples with the addend at a chosen distance
  from the product, near cancellation, with tiny products (subnormal and underflowing
  results) and near overflow, at every operation, both widths, all five rounding modes and
  the widening forms with ``a_ext`` 0 and 1.

  - Random, Edge-DSP packages, four seeds: 12,000,000 micro-ops (14.8 million active
    elements), 0 mismatches; among the results 680,486 subnormal, 567,038 with UF, 1,038,929
    with OF, 960,332 with NV, 653,988 zeros (222,857 of them -0), 5,842,829 exact, and 4,399
    at the smallest normal number and inexact (1,687 with UF, 2,712 without).
  - Random with reset asserted at random under traffic (one cycle in 500), two seeds with the
    Edge-DSP packages and one with the Sensor-Hub packages: 5,952,276 micro-ops checked, 13,339
    resets, 47,724 requests in flight at a reset dropped; 0 mismatches and no response from a
    request in flight at a reset.
  - Directed sweep over every combination of 42 edge values per width (zeros, smallest and
    largest subnormals and normals, 1.0 and its neighbours, powers of two, infinities, NaNs)
    for the two-operand forms, 20 x 20 x 42 for the fused forms, and the widening forms with
    binary32 and binary64 edge values, in every rounding mode: 1,794,660 micro-ops, 0
    mismatches.
  - The host processor's ``fma``, ``fmaf``, additions and products (RNE, RTZ, RDN, RUP) agreed
    with the model on every non-NaN result and its flags, and on NaN-ness, in all of these
    runs (about 23.9 million elements).
  - Planted faults: 18 one-line changes (rounding increment, tininess at both widths, alignment
    sticky, zero sign, zero-product scale, guard bits, Booth rows, minimum exponent, shift
    limit, magnitude select, inf * 0 detection, alignment clamp, sticky ORs, overflow compare,
    addend clamp threshold), each on a copy, each caught by a mismatch or an assertion except
    one shown equivalent (the carry chosen for the upper part of Z1 only changes the result's
    sign decision when the difference is exactly zero, whose sign the zero rule sets anyway).
    One fault (an alignment shift one short of the sticky-only position) was caught only after
    the smallest subnormals and large powers of two were added to the operand classes and the
    edge values.

* Synthesis (``make synth CONFIG=sensor_hub SYN_TOP=pip_fma``, OpenROAD flow, ASAP7, before
  placement, no wire parasitics): 33,756 cells, 1,893 flip-flops, area 4,139 um^2. Slow
  corner: worst setup slack +53 ps on the input paths (request port to stage 1 with the SDC's
  800 ps input delay: stage 1 takes about 1.1 ns), +781 ps register to register (worst in
  stage 4: limit marker, count, exponent and overflow compare), +915 ps register to output.
  Fast corner: hold slack -2 ps before hold repair.
* Unit bench ``dv/tests/fma`` (written separately from this specification; reference model
  over DPI and the softfloat corner-vector file), ``python3 dv/run_tests.py --bench fma``:
  6 of 6 tests pass (short, corner, long_random on both configurations); per configuration
  4,990, 24,173 (all from the corner file) and 499,975 micro-ops checked, 0 errors.
* Whole-design lint (Verilator ``-Wall`` and slang, ``pip_top``, Edge-DSP) with ``pip_fma``
  instantiated in ``pip_cluster_lane`` and ``pip_perm_fred``: no warning.
* Not run: top-level tests; gate-level simulation; layout of the unit. The timing figures above
  have no wire parasitics.
