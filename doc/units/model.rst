Reference model
===============

The C++ reference model in ``dv/model`` is an architectural model of Pipit-VPU, written
independently of the RTL. It executes the host-dispatched vector instruction stream in program
order, one instruction at a time, with the CSR snapshot that came with each instruction, on its
own vector register file (VRF) and sparse memory. The scoreboard calls it over DPI-C and checks
every VRF element-group (EG) write, completion, trap, trimmed vl, flags and the final memory
image against it; the Spike comparison (:doc:`programs`) links its C++ API directly.

Files
-----

========================== ===================================================================
file                       content
========================== ===================================================================
``pip_model.h``            public C++ API (namespace ``pip_model``)
``pip_model_int.h``        internal definitions shared by the model's sources
``pip_model.cpp``          state, memory, translation, history, API
``pip_model_decode.cpp``   decode, legality and operand shapes (``pip_dec_t`` fields)
``pip_model_exec.cpp``     integer, fixed-point, FP element-wise, mask, reduction, permute
``pip_model_mem.cpp``      loads and stores, traps, fault-only-first, bus errors
``pip_model_fp.cpp``       IEEE 754 binary32/binary64 arithmetic (no external library)
``pip_model_dpi.cpp``      DPI-C wrapper (flat C functions, scalar arguments only)
``pip_model_dpi_pkg.sv``   SystemVerilog imports and helpers on ``pip_pkg`` types
``test/pip_model_test.cpp`` directed self-test
``test/pip_model_fp_test.cpp`` FP arithmetic against the host FPU
``Makefile``               ``make -C dv/model test``: library and both tests in ``build/model``
========================== ===================================================================

The sources are C++17 and are compiled with ``-O2`` (never ``-march=native``). A Verilator
bench lists the ``.cpp`` files in its ``tb.f`` (see ``dv/tests/model_dpi/tb.f``).

Configuration
-------------

``pip_model::Config``: ``vlen`` (128 or 512; any power of two that is a multiple of DLEN),
``lanes`` (DLEN = 64 x lanes) and ``axi_bytes`` (AXI data width in bytes, the granularity of
errored read beats). Edge-DSP is {512, 4, 32}, Sensor-Hub {128, 2, 16}. The SV helper
``pip_model_new_cfg()`` takes the values from ``pip_cfg_pkg``.

VRF layout (architecture section 5): EG j of register r holds bytes [j x DLEN/8, (j+1) x
DLEN/8) of the register; lane L of that EG holds bytes [8L, 8L+8). A word is addressed by
(reg, eg, lane).

Inputs
------

``Insn``: instruction bits, PC, operand A (rs1 or fs1 value, the base address of memory
accesses), operand B (rs2 value, the stride) and the snapshot: ``vtype`` (vill, vma, vta, vsew,
vlmul as in the vtype CSR; ``vtype_from_csr`` converts the raw CSR), ``vl``, ``vstart``,
``frm``, ``vxrm`` and the access privilege (carried, not interpreted). vset* never reach the
model (they are illegal, as in the decoder).

Write policy
------------

For each instruction, with body = elements [vstart, vl) (for whole-register accesses and
vmv<nr>r.v [vstart, evl); for vlm.v [vstart, ceil(vl/8))):

- EGs of the destination group that hold no body element are not written.
- Within a written EG: an active body element takes its result; an inactive body element takes
  all ones if vma = 1, else keeps its old value; a tail element takes all ones if vta = 1, else
  keeps its old value; a prestart element keeps its old value.
- Mask destinations (compares, vmadc/vmsbc, mask logicals, vmsbf/vmsif/vmsof) and vlm.v are
  always tail-agnostic: their tail bits in written EGs are ones. Tail bits run up to VLEN
  (for fractional LMUL the tail includes the elements past VLMAX in the same register).
- Reductions, vmv.s.x and vfmv.s.f write element 0; their body is element 0, so only EG 0 of
  vd is written, the rest of it under the tail policy. vmv.s.x and vfmv.s.f write nothing when
  vl = 0 or vstart >= vl; reductions write nothing when vl = 0.
- vslideup/vslideup.vi: body elements below OFFSET keep their old value (section 16.3.1).
- vcompress: EG selection uses [0, vl); elements from the packed count on are tail elements.
- A partial instruction (trap at element k) uses body [vstart, k), and every element at or past
  k keeps its old value, tail included.
- A fault-only-first load trimmed to vl = k executes exactly as if vl were k (tail policy for
  the elements from k on in written EGs).

Each executed instruction returns its written EGs (reg, eg, final lane words) in increasing
(reg, eg) order.

Execution
---------

Integer (sections 11, 12, 15, 16 of the RISC-V "V" Vector Extension 1.0): every OPIVV, OPIVX,
OPIVI, OPMVV and OPMVX instruction: add/sub/reverse-sub, min/max, logic, shifts, carry
(vadc, vsbc, vmadc, vmsbc), compares, merge/move, multiply (high parts included), divide and
remainder (divide by zero and overflow results of section 11.11), multiply-add, widening and
.w forms, narrowing shifts, vzext/vsext, saturating add/sub, averaging add/sub, vsmul, scaling
shifts and narrowing clips (vxrm rnu/rne/rdn/rod, vxsat), mask logicals, vcpop, vfirst, vmsbf,
vmsif, vmsof, viota, vid, vmv.x.s, vmv.s.x, vmv<nr>r.v, slides (up, down, 1up, 1down),
vrgather (vv, vx, vi), vrgatherei16, vcompress, integer reductions (single and widening).

Floating point (section 13) at SEW 32 and 64 (FP16 is not supported: FP at SEW 8/16 is
illegal): add, sub, reverse sub, mul, div, reverse div, sqrt, the eight FMA forms, widening
add/sub/mul/FMA (.vv, .vf, .wv, .wf), min/max (IEEE 754-2019 minimumNumber/maximumNumber as in
the F extension), sign injection, compares (vmfeq/vmfne quiet; vmflt/vmfle/vmfgt/vmfge
signalling), vfclass, vfmerge, vfmv.v.f, vfmv.s.f, vfmv.f.s (NaN-boxed at SEW 32), FP slides,
all single-width, widening and narrowing conversions (including rtz and rod forms), vfrec7 and
vfrsqrt7 (7-bit tables generated from the definition in sections 13.9 and 13.10), and the FP
reductions. Rounding: the five RISC-V modes from frm, tininess detected after rounding. NaN
results are the canonical NaN; signalling NaN inputs raise NV; scalar FP operands at SEW 32 that
are not NaN-boxed are read as the canonical NaN. Results and fflags follow the semantics of
Berkeley SoftFloat with the RISC-V specialization; the model implements them itself (no
SoftFloat C library is served by Debian).

Loads and stores (section 7): unit-stride, strided (any stride, including 0 and negative),
indexed ordered and unordered (index zero-extended; elements accessed in element order, so a
later duplicate index wins for stores), mask (vlm.v/vsm.v), whole-register (vl<n>re<eew>.v,
vs<n>r.v) and fault-only-first. Masked-off elements are not accessed and never fault.

Memory, translation, faults, bus errors
---------------------------------------

- Memory is sparse and byte-addressed by physical address; bytes never written read as zero.
  ``mem_read8/64``, ``mem_write8/64`` initialise and inspect it; ``mem_pages()`` lists the 4 KiB
  pages that hold written bytes (for the final-image comparison).
- Translation: a virtual page maps to the physical page given by ``map_page`` (the same map as
  the translation agent), otherwise virtual = physical.
- ``set_page_fault(va, load, store)`` places a page fault or an access fault on a virtual page,
  per direction. Per active element, in element order from vstart: a misaligned element address
  (not a multiple of the element size) traps with the misaligned cause whatever the page gives;
  otherwise a fault on its page traps with the page or access fault cause. ``tval`` is the
  element's virtual address. A trap at k > vstart is partial.
- Fault-only-first: a fault at element k > 0 trims vl to k (no trap, ``vl_trimmed``, ``new_vl``);
  at element 0 it traps.
- ``add_bus_error(lo, hi, resp)`` (physical range, SLVERR or DECERR): the instruction completes.
  A load byte whose aligned ``axi_bytes`` beat intersects a range reads as zero; a store byte
  inside a range is not written. The result reports ``bus_error``, read/write, the response and
  the address of the first errored element: the physical address of the first byte of the first
  active body element, in element order, that has an errored byte (the bus-error address of the
  register map, ``BUS_ADDR``). Only active elements are accessed; a testbench that places ranges
  on whole beats gets the same answer as the AXI agent.

Results and history
-------------------

``Result``: ``seq`` (instruction number, 0, 1, 2 ... in execution order), ``trap``, ``partial``,
``cause`` (0 when no trap; 2 illegal, 4/6 misaligned, 5/7 access fault, 13/15 page fault),
``tval`` (the instruction bits for an illegal instruction), ``elem`` (k; vstart for an illegal
instruction), ``vl_trimmed``/``new_vl``, ``fflags`` (NV 16, DZ 8, OF 4, UF 2, NX 1; OR over the
executed elements), ``vxsat``, ``xres_valid``/``xres`` (vmv.x.s sign-extended, vfmv.f.s, vcpop.m,
vfirst.m with -1 when no bit is set), the bus-error fields and ``writes``.

``execute(insn, commit)``: with ``commit = false`` the result is computed and nothing changes
(no VRF or memory write, no history entry); the DPI returns ``PIP_MODEL_PROBE`` for it. This
serves resolution checks before commit. Committed results stay in a history:
``wrote(seq, reg, eg)`` tells whether instruction ``seq`` wrote that word;
``expected(seq, reg, eg, lane)`` is the word's value after instruction ``seq`` (its own write, or
the latest earlier one); ``release_before(seq)`` forgets older entries. Initialise the VRF with
``set_vreg_word`` before executing (after the first execution it changes the current state only).

Illegal instructions
--------------------

The legality rules are those of :doc:`dec` ("Legality"), rules 1 to 8. Rule 9, the decoder's
built-class set, is ``Config::built_classes`` (``set_built_classes``, DPI
``pip_model_set_built_classes``), a mask with the class numbering of :doc:`dec` (``InsnClass``);
its default holds every class, so the model executes every RVV-legal instruction.
A testbench of an RTL release step sets the RTL's ``CLS_BUILT`` so that the model traps where
the RTL does. ``Decoded::rvv_legal`` gives the legality before rule 9 and ``iclass`` the class.
Segment accesses are executed as section 7.8 of the vector specification defines them, with the
project's trap rule: field f of segment i is at the segment's address + f x EEW in group vd + f x
EMUL (one register per field for a fractional EMUL); all fields of a segment are checked
(alignment, then the page's fault) before any of them is accessed, so a trap at segment k leaves
all of segment k unwritten; vstart, the trap element and a trimmed vl count segments (see
:doc:`lsu`, "Segment accesses"). The RTL's built set (``CLS_BUILT``) holds every segment
class; a class outside it would be treated as illegal by the testbenches of the RTL. An illegal instruction traps with cause 2,
tval = the bits, elem = vstart, and changes nothing.

Decode and operand shape
------------------------

``decode(bits, snapshot)`` returns a ``Decoded`` record whose first fields are those of
``pip_pkg::pip_dec_t`` with the encodings of :doc:`dec`: unit, op (``pip_valu_op_e`` for
ARITH0, the tables of :doc:`dec` for ARITH1, ARITH2, PERM and LSU; the C++ enums ``ValuOp``,
``MulOp``, ``FpOp``, ``PermOp``, ``LsuOp`` carry the same numbers), vm, vd/vs1/vs2, src1, the read
and write flags, mask layouts, v0_rd, eew/emul per operand, nonseq, evl, vxsat_wr, fp, xres and
the memory fields. The SV helper ``pip_model_decode_disp(h, disp)`` builds a ``pip_dec_t`` from
it, so a decoder test compares records directly. Fields of an illegal record are unspecified.

DPI-C interface
---------------

``pip_model_dpi_pkg`` (compile after ``pip_pkg``). Every function takes the handle ``h`` from
``pip_model_new(vlen, lanes, axi_bytes)`` (-1 for a bad configuration) or
``pip_model_new_cfg()``. Arguments are ``int``, ``int unsigned`` or ``longint unsigned``.

================================================ ============================================
function                                         purpose
================================================ ============================================
pip_model_reset(h)                               VRF zero, memory, maps, faults, history clear
pip_model_set_built_classes(h, mask)             legal instruction classes (rule 9)
pip_model_vreg_word / pip_model_set_vreg_word    VRF word (reg, eg, lane)
pip_model_mem_read8/64, pip_model_mem_write8/64  memory by physical address
pip_model_mem_num_pages, pip_model_mem_page(i)   written pages, sorted
pip_model_map_page / unmap_page                  translation
pip_model_set_page_fault(h, va, load, store)     ``PIP_FAULT_NONE/PAGE/ACCESS`` per direction
pip_model_add_bus_error(h, lo, hi, resp)         resp 2 SLVERR, 3 DECERR
pip_model_execute(h, insn, pc, opa, opb, vtype,  returns the instruction number; ``vtype`` is
vl, vstart, frm, vxrm, priv, commit)             the packed ``pip_vtype_t``
pip_model_execute_disp(h, disp, commit)          the same from a ``pip_disp_t``
pip_model_res(h, seq, RES_*)                     result field (``pip_model_res_e``)
pip_model_res_write_reg/eg/lane(h, seq, i[, l])  i-th written EG, i < RES_NUM_WRITES
pip_model_wrote(h, seq, reg, eg)                 1 if instruction seq wrote the word
pip_model_expected(h, seq, reg, eg, lane)        word value after instruction seq
pip_model_num_executed, pip_model_release_before history
pip_model_decode(h, insn, vtype, vl, vstart,     decode; fields by pip_model_dec(h, DEC_*)
frm), pip_model_decode_disp(h, disp)             or as a ``pip_dec_t``
================================================ ============================================

Choices where the specification leaves freedom
----------------------------------------------

- FP reductions (section 14.3). vfredosum and vfwredosum add the active elements to vs1[0] in
  element order, one rounding each (vfwredosum widens each element exactly first); without an
  active element the result is vs1[0] unchanged. vfredusum, vfwredusum, vfredmin and vfredmax
  use the tree order of the permute specification ("Datapaths", FP reductions), which depends on
  the configuration (DLEN and lanes): inactive and tail elements of the source EGs up to vl's EG
  are replaced by the identity (-0.0, +0.0 under RDN, the canonical NaN for min/max); for
  vfwredusum each leaf lane word is the binary64 sum of its two binary32 elements; the EGs are
  paired in source order as a binary counter and the remaining partials folded from the lowest
  level up; then lane words are paired (l with l + lanes/2^s), the two binary32 slots of word 0
  are combined, and the result is op(vs1[0], tree) in slot 0. fflags are the OR over all these
  operations. Without an active element vfredmin and vfredmax copy vs1[0] unchanged with no
  flag (section 14.3 requires it), while vfredusum and vfwredusum still take op(vs1[0], tree):
  a NaN vs1[0] becomes the canonical NaN, with NV for a signalling one (the section allows it;
  Spike does the same). Spike orders the unordered sums its own way, so the comparison with
  Spike waives the results of these four instructions (:doc:`programs`).
- A misaligned element address reports the misaligned cause before the page's fault.
- Fault-only-first trims on any synchronous exception of an element k > 0, misaligned included.
- Bus errors are seen only by active elements' bytes (see above).

Self-test
---------

``make -C dv/model test`` builds the library and two tests in ``build/model``; the bench
``dv/tests/model_dpi`` runs the same two through DPI-C under ``make test`` (tests ``selftest``
and ``fp_host``, both configurations).

- ``pip_model_test``: directed checks whose expected values are derived by hand from the
  specification text (section cited at each check): vxrm rounding of vssrl and vaadd in all
  four modes, vsmul and vsadd saturation, narrowing clips with rounding-induced saturation,
  vmadc/vmsbc with and without carry, masks, policies and vstart with EG selection at both
  configurations, divide corner cases, widening and extension, mask and permute instructions,
  unit-stride/strided/indexed/whole/mask accesses, fault-only-first trimming and the element-0
  trap, partial load and store traps and the restart, misaligned and masked-off elements, bus
  errors on read beats and on writes, the page map, illegal encodings, decode shapes and the
  built-class set, and FP rounding, flags, NaN rules, conversions and the estimate tables.
- ``pip_model_fp_test``: 2.7 million random operations (operands biased towards subnormals,
  cancellation, overflow, ties and special values) of add, sub, mul, div, sqrt, fused
  multiply-add, binary64-to-binary32 and int64-to-FP conversion at both widths, in the four
  rounding modes the host offers, compared bit by bit and flag by flag with the host's SSE2
  FPU, an independent IEEE 754 implementation that also detects tininess after rounding. Host
  NaN results must be the canonical NaN in the model; for (inf x 0) + qNaN the RISC-V invalid
  flag is expected (IEEE 754 leaves it to the implementation). RMM is covered by the directed
  checks only.

The bench's test ``smoke`` calls the model from SystemVerilog through the package and checks a
vadd.vv with a tail-agnostic EG, a store, a partial load trap, vmv.x.s, a non-committing
execute and a whole decoded ``pip_dec_t`` record.

Not covered yet: the model has no random self-consistency test of integer instructions of its
own; that comparison comes from the Spike flow (:doc:`programs`), which checks every
instruction of the kernels and of the directed programs against Spike.
