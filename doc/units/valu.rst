VALU lane (pip_valu_lane)
=========================

``pip_valu_lane`` is the integer, logic, shift, compare, widening/narrowing and fixed-point
datapath of one 64-bit lane behind the ARITH0 sequencer (:doc:`seq`). It is instantiated once
per lane in ``pip_lane`` and executes one micro-op (``pip_valu_pkg::pip_fu_req_t``) per cycle
on the lane's 64-bit word at SEW 8, 16, 32 or 64. It has no multiplier and no divider (ARITH1).

Files: ``rtl/valu/pip_valu_lane.sv`` (stages, operation select), ``pip_valu_padd.sv``
(partitioned adder), ``pip_valu_ext.sv`` (element extension), ``pip_valu_shift.sv``
(partitioned shifter with guard and sticky bits), ``pip_valu_fix.sv`` (rounding, saturation,
clipping, narrowing pack). File list ``rtl/valu/valu.f``. Bus types in ``rtl/pkg/pip_valu_pkg.sv``.

Ports
-----

=========== ===== ============================== ===============================================
port        dir   type                           meaning
=========== ===== ============================== ===============================================
i_clk       in    logic                          clock
i_rst_n     in    logic                          synchronous reset, active low (valid bits only)
i_req       in    pip_valu_pkg::pip_fu_req_t     micro-op of this lane (from the sequencer's
                                                 request register)
o_rsp       out   pip_valu_pkg::pip_fu_rsp_t     result (registered)
=========== ===== ============================== ===============================================

The fields of both structs are specified in :doc:`seq` ("Functional-unit buses"). The lane
uses ``op``, ``sew``, ``a_ext``, ``b_ext``, ``a``, ``b``, ``ebit``, ``eact``, ``ebase``,
``vxrm``; ``c`` and ``frm`` are ignored and ``o_rsp.fflags`` is 0.

Timing
------

Fixed latency 2, fully pipelined, never stalls: ``i_req.valid`` in cycle t gives
``o_rsp.valid`` in cycle t+2 with that micro-op's result; one micro-op per cycle. Stage 1
(cycle t) holds operand extension and inversion, the partitioned 64-bit adder, the shifters,
logic, equality, merge and index generation; stage 2 (cycle t+1) holds what follows an
add or a shift: selection by compare, saturation, the rounding increment, clipping, compare
bits and narrowing pack. Each stage has at most one 64-bit add or shift of logic depth.

====================================================== ======================================
op                                                     logic in stage 2
====================================================== ======================================
ADD SUB RSUB ADC SBC AND OR XOR SLL SRL SRA MERGE      none (registered stage-1 result)
WADDU WADD WSUBU WSUB ZEXT SEXT MAND..MXNOR ID MV_SX
MV_NR NSRL NSRA
MSEQ..MSGT MADC MSBC                                   compare or carry bits
MINU MIN MAXU MAX                                      select by compare
SADDU SADD SSUBU SSUB                                  saturation
AADDU AADD ASUBU ASUB SSRL SSRA                        rounding increment
NCLIPU NCLIP                                           rounding increment, clip
====================================================== ======================================

Reset clears the two valid flags; data registers have enables and no reset.

Operands and element conventions
--------------------------------

Let ``s = i_req.sew``, ``W = 8 << s`` bits, ``n = 8 >> s`` elements per lane word; element e is
bits ``[e*W +: W]``. Operand preparation (stage 1):

* ``A`` = ``a`` if ``a_ext = 0``, else ``ext(a, s, a_ext)``: element e of width W is the element
  e of width ``W >> a_ext`` taken from the low ``64 >> a_ext`` bits of ``a``, sign-extended for
  WADD, WSUB, SEXT, zero-extended otherwise.
* ``B`` = ``b`` if ``b_ext = 0``, else ``ext(b, s, 1)`` with the same sign rule.
* Shift amount of element e: the low ``log2(W)`` bits of element e of B (for NARROW ops this is
  the ``log2(2*SEW)`` bits of the SEW-wide vs1 element, RISC-V "V" Vector Extension 1.0,
  section 11.7).
* For ops with a narrow result (NSRL, NSRA, NCLIPU, NCLIP), s is the width of the wide source
  (2*SEW) and the SEW-wide results are packed: result element e goes to bits
  ``[e*(W/2) +: W/2]`` of ``data[31:0]``; ``data[63:32] = 0``.

``vxsat[e]`` is 1 only when element e saturated and ``eact[e] = 1``. ``ebit`` of the response is
zero for ops that produce no bits. Slots ``e >= n`` of every per-element output are zero.

Operations
----------

References are sections of RISC-V "V" Vector Extension 1.0. ``x[e]`` is element e of operand
x at width W, ``u()`` unsigned, ``s()`` signed (two's complement at W bits), results modulo
2^W unless stated.

Integer arithmetic

========== ============================================= =========
op         result element e                              section
========== ============================================= =========
ADD        A + B                                         11.1
SUB        A - B                                         11.1
RSUB       B - A                                         11.1
ADC        A + B + ebit[e]                               11.4
SBC        A - B - ebit[e]                               11.4
MADC       ebit out: carry-out of u(A) + u(B) + ebit[e]  11.4
MSBC       ebit out: borrow-out of u(A) - u(B) - ebit[e] 11.4
WADDU      A + B (operands zero-extended by a_ext/b_ext) 11.2
WADD       A + B (operands sign-extended)                11.2
WSUBU      A - B (zero-extended)                         11.2
WSUB       A - B (sign-extended)                         11.2
ZEXT       A (zero-extended by factor 2^a_ext)           11.3
SEXT       A (sign-extended by factor 2^a_ext)           11.3
MINU MAXU  min / max of u(A), u(B)                       11.9
MIN MAX    min / max of s(A), s(B)                       11.9
========== ============================================= =========

The sequencer supplies ``ebit = 0`` for MADC and MSBC without carry-in (``vm = 1``), so the
same formula covers vmadc.vv/.vx/.vi and vmadc.vvm/.vxm/.vim.

Logic, shifts, compares, moves

========== ============================================= =========
op         result                                        section
========== ============================================= =========
AND OR XOR A & B, A | B, A ^ B                           11.5
SLL        A << sh                                       11.6
SRL SRA    u(A) >> sh, s(A) >> sh                        11.6
NSRL NSRA  u(A) >> sh, s(A) >> sh, low W/2 bits, packed  11.7
MSEQ MSNE  ebit out: A == B, A != B                      11.8
MSLTU MSLT ebit out: A < B (unsigned, signed)            11.8
MSLEU MSLE ebit out: A <= B                              11.8
MSGTU MSGT ebit out: A > B                               11.8
MERGE      ebit[e] ? B : A (vmerge; vmv.v.* with ebit=1) 11.15, 11.16
MV_SX      B                                             16.1
MV_NR      A (whole-register move)                       16.6
ID         element index ``ebase + e`` modulo 2^W        15.9
========== ============================================= =========

Mask-register logical (15.1), on the whole 64-bit word regardless of s: MAND ``A & B``,
MNAND ``~(A & B)``, MANDN ``A & ~B``, MXOR ``A ^ B``, MOR ``A | B``, MNOR ``~(A | B)``,
MORN ``A | ~B``, MXNOR ``~(A ^ B)`` (A = vs2, B = vs1).

Fixed point (chapter 12)

Rounding (section 3.8, vxrm): for a value v shifted right by d bits the increment is
``r = 0`` when d = 0, else, with ``g = v[d-1]`` (guard), ``t = (v[d-2:0] != 0)`` (sticky) and
``l = v[d]`` (result LSB): rnu (0) ``r = g``; rne (1) ``r = g & (t | l)``; rdn (2) ``r = 0``;
rod (3) ``r = !l & (g | t)``. ``roundoff(v, d) = (v >> d) + r``.

========== ==================================================================== =========
op         result element e                                                     section
========== ==================================================================== =========
SADDU      u(A) + u(B), saturated to 2^W - 1; vxsat on saturation               12.1
SADD       s(A) + s(B), saturated to [-2^(W-1), 2^(W-1) - 1]; vxsat             12.1
SSUBU      u(A) - u(B), saturated to 0; vxsat                                   12.1
SSUB       s(A) - s(B), saturated; vxsat                                        12.1
AADDU      roundoff(u(A) + u(B), 1), sum at W+1 bits                            12.2
AADD       roundoff(s(A) + s(B), 1)                                             12.2
ASUBU      roundoff(u(A) - u(B), 1), difference signed at W+1 bits              12.2
ASUB       roundoff(s(A) - s(B), 1)                                             12.2
SSRL       roundoff(u(A), sh)                                                   12.4
SSRA       roundoff(s(A), sh)                                                   12.4
NCLIPU     roundoff(u(A), sh) clipped to [0, 2^(W/2) - 1]; vxsat; packed        12.5
NCLIP      roundoff(s(A), sh) clipped to [-2^(W/2-1), 2^(W/2-1) - 1]; vxsat     12.5
========== ==================================================================== =========

Averaging ops never saturate (the rounded W+1-bit value shifted by one always fits in W
bits). The .vx/.vi forms are the same ops with B the replicated scalar or immediate.

Implementation notes
--------------------

* Partitioned adder: one 73-bit addition of eight 9-bit slices (a gap bit below each byte).
  The gap pair (x, y) is (1, 0) inside an element (carry passes), (c, c) at an element's first
  byte (carry-in c, carry of the lower element stopped); the gap sum bit is the lower
  element's carry-out. Subtraction adds ``~B`` with carry-in 1 (borrow-in: ``!ebit``).
  Signed compare and the (W+1)-th sum bit use ``A_msb ^ Y_msb ^ carry_out``.
* Shifter: one right/left shifter per element width (8 of 8 bits, 4 of 16, 2 of 32, 1 of 64)
  selected by s; right shifts also give the guard and sticky bits of the bits shifted out.
* Stage 2 rounding uses a second pass of the partitioned adder as an incrementer with r at the
  carry-in of each element; clipping compares the rounded wide value with the narrow range.

Status
------

Run: Verilator ``-Wall`` and slang lint, Yosys elaboration and Verible format on both
configurations. The unit tests written from this document do not exist yet. The longest
stage-2 path to confirm in synthesis is NCLIP: rounding increment, clip compare and pack.

Not built
---------

Nothing of the op list above is missing. Multiply, multiply-add, vsmul and divide belong to
ARITH1 and are not executed here.
