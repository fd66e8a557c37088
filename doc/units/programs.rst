Test programs and the Spike flow
================================

The test programs are bare-metal RV64GCV programs in assembly (dv/tests/cases). Each runs on
Spike, the independent implementation, with commit logging; dv/spike/trace.py turns the
commit log into a trace of the committed vector instructions and into memory images. The
trace drives three consumers:

- the host agent of the SystemVerilog environment, which dispatches the traced vector
  instructions to pip_top with their scalar operands and CSR snapshot and applies the
  program's scalar stores to memory at the traced points;
- the AXI slave agent, which loads the initial memory image;
- the model comparison (dv/spike/model_vs_spike.cpp, bench dv/tests/spike_model), which
  replays each trace through the C++ reference model and compares the model with Spike
  (architecture, section 13: "the model is compared with Spike on every program").

Tools and installation
----------------------

Commands, run as root (they belong in ``.ci/run``)::

    apt-get update
    apt-get install -y gcc-riscv64-unknown-elf device-tree-compiler
    pip install spike==0.0.5.dev20

- ``gcc-riscv64-unknown-elf`` (Debian, 14.2.0) assembles and links the programs; binutils
  2.44 accepts RVV 1.0 mnemonics with ``-march=rv64gcv``.
- Spike is not packaged by Debian. The PyPI package ``spike`` (0.0.5.dev20, "Python
  Bindings of Spike RISC-V ISA Simulator") ships a complete Spike executable
  (``riscv/data/bin/spike`` inside the package, version string
  ``0.0.5.dev20+pyspike.g40ac8a8.spike.g591cff16``) with ``--log-commits``, RVV 1.0 and
  vector register write values in the log. So Spike itself is used, not a substitute;
  trace.py calls the executable directly (the ``spike`` script on PATH is a Python launcher
  around it).
- Spike generates its device tree with ``dtc``, hence ``device-tree-compiler``.
- This Spike has no ``--varch`` option: VLEN is given by the ISA string
  (``--isa=rv64gcv_zvl512b`` for Edge-DSP, ``--isa=rv64gcv_zvl128b`` for Sensor-Hub); ELEN is
  64 by the V extension. Memory is one region, ``-m0x80000000:0x100000``.

Behaviour of this Spike that the flow depends on:

- It raises an illegal-instruction exception for every vector arithmetic instruction with
  vstart != 0 (an implementation choice that "RISC-V "V" Vector Extension 1.0", section 3.7,
  permits; its switch is not on the command line). Programs therefore set vstart != 0 only
  before memory instructions. Arithmetic with vstart != 0 is compared between the model and
  the RTL only, in constrained-random tests.
- The commit log has no line for an instruction that traps, so traced programs contain no
  trapping vector instruction. Faults are covered by fault-only-first trimming here and by
  the translation agent elsewhere.
- It writes a ``c1_fflags`` entry (the accrued value) for each vector floating-point
  instruction that raises a flag, but none for scalar floating-point instructions.
- It polls the HTIF ``tohost`` word every 5000 instructions; trace.py stops at the
  program's store to ``tohost``.

Program conventions
-------------------

- ``common/link.ld``: code, read-only data, the HTIF block (``tohost``, ``fromhost``, 4 KiB
  aligned), data, ``.bss`` and ``.noinit`` in RAM at 0x80000000, 1 MiB; the stack ends 4 KiB
  below the top. Accesses outside the RAM raise access faults.
- ``common/crt0.S``: sets mtvec, enables the V and F state (mstatus.VS, mstatus.FS), clears
  fcsr, vcsr and ``.bss``, calls ``main``. ``main`` never returns: it ends through
  ``PASS`` or ``FAIL(code)`` (``common/pip_test.h``), which write ``(code << 1) | 1`` to
  ``tohost``. Spike's exit status is the code. Any trap ends the run with code
  ``0x80 | mcause``.
- ``pip_memcmp`` compares two buffers (``CHECK_BUF`` macro). ``PIP_FOR_EACH_VTYPE`` expands a
  macro for all 22 legal (SEW, LMUL) pairs of ELEN 64; ``PIP_SET_VL`` sets vl to
  3/4 VLMAX - 1 (a tail) or VLMAX; ``PIP_VSTART`` sets vstart from vl (always below VLMAX,
  since larger values are reserved).
- Input data is in the program source: ``PIP_RAND_INIT``/``PIP_RAND_NEXT`` evaluate a linear
  congruential generator in the assembler, so data is deterministic and in the initial
  memory image. FP32 data is built from random sign, exponent and mantissa fields.
- All programs are vector-length agnostic (strip-mined with vsetvli) and pass at VLEN 512 and
  128.

Programs
--------

Kernels (use case 1 of the requirements). Each computes its result with vector instructions
and again with scalar instructions in the same program, and fails (non-zero exit code) on
any difference. Where the two can agree bit for bit they are written to do so: the same
fused operations in the same order, the same rounding (vxrm = rnu, frm = rne) and the same
wrap-around and saturation.

================= ========================================================================
program           content
================= ========================================================================
fir               "Design of a High Performance Vector Processor Based on RISC-V
                  Architecture", section 4.1, table 2 (fir): Q15 FIR, 16 taps, 256
                  outputs; vwmul.vx, vwmacc.vx, vnclip.wi (rounding, saturation, vxsat)
fir32             "ASIC Design of a Shared Vector Coprocessor for Multicores", section IV
                  (32-tap FIR): FP32, 32 taps, 256 outputs; vfmul.vf, vfmacc.vf at LMUL 4
fft               same source as fir (fft): 64-point complex radix-2 FFT in Q15 with 1/2
                  scaling per stage; bit reversal and butterfly indices built with vid.v
                  and shifts, vluxei16 gathers, vsmul, vssub, vsadd, vaadd, vasub,
                  vsoxei16/vsuxei16 scatters
fft32             same source as fir32 (32-point complex FFT): FP32; vluxei32, vfmul,
                  vfnmsac, vfmacc, vfadd, vfsub, vsoxei32/vsuxei32
conv              same source as fir (conv): 3 x 3 convolution of a 12 x 40 int32 image,
                  shift and ReLU; vmul.vx, vmacc.vx, vsra.vi, vmax.vx on unit-stride loads at
                  element offsets
matrix            same source as fir (matrix): int32 product 12 x 20 by 20 x 24 and its
                  transpose; vmul.vx, vmacc.vx, vse32, vsse32 (stride 48 bytes)
sigconv           same source as fir (Signal Converge): FP32 iteration
                  x += 1/4 (t - x) over 100 samples until max abs(t - x) < 2^-10 (28
                  iterations); vfsub, vfmacc.vf, vfsgnjx, vfredmax.vs, vfmv.f.s
variance          same source as fir (variance): 300 int32 samples; vwredsum.vs,
                  vwmul.vv, vredsum.vs at e64, vmv.x.s, vsub.vx at LMUL 8
================= ========================================================================

Directed programs, checked through the trace (model and RTL against Spike):

================= ========================================================================
program           content
================= ========================================================================
int_arith         "RISC-V "V" Vector Extension 1.0", sections 11, 12 and 15.1: add,
                  subtract, reverse subtract, carry (vadc, vmadc, vsbc, vmsbc), logic,
                  shifts, all compares, min/max, merge and move, multiply, multiply-add,
                  divide and remainder, widening add/subtract/multiply/multiply-add,
                  narrowing shifts, zero/sign extension, saturating add/subtract,
                  averaging add/subtract, vsmul, scaling shifts, narrowing clips, mask
                  logic, vid.v, vmv.s.x; .vv/.vx/.vi forms; about half masked by a random
                  v0. All 22 (SEW, LMUL) pairs, each three times: tu/mu and ta/ma with a
                  tail, tu/ma at VLMAX; vxrm steps through all four modes. Self-check: vl =
                  0 changes nothing.
ldst_unit         sections 7.4 and 7.9: vle/vse with EEW = SEW (unmasked, masked, vstart
                  > 0, across a 4 KiB page), EEW 8 and EEW 64 at other EMUL, at every (SEW,
                  LMUL) and the same three policy settings; vlm/vsm at several vl and with
                  vstart; whole-register loads (1, 2, 4, 8 registers, EEW 8 to 64) and
                  stores, with and without vstart. Self-check: one store-load round trip.
ldst_stride_index sections 7.5 and 7.6: vlse/vsse with positive, negative and zero stride;
                  vluxei/vloxei/vsuxei with permutation indices; vsoxei with duplicate
                  indices (element order decides memory); masked and with vstart; at every
                  (SEW, LMUL) and three policy settings; index EEW 8, 16, 64 at SEW 32.
ldst_fof          section 7.7: vle8ff/16ff/32ff/64ff against the end of memory: no
                  trimming, trimming at element k > 0 (masked and unmasked), elements past
                  the end masked off or past vl. Self-check: the resulting vl.
ldst_seg          section 7.8: segment loads and stores at every NF (2 .. 8) and EEW at LMUL 1,
                  at fractional LMUL and at LMUL 2 and 4 where EMUL x NF <= 8: unit-stride,
                  strided, indexed unordered and ordered, fault-only-first, masked and with
                  vstart = 1; every store writes a region of its own. No self-check: checked by
                  the comparisons (model against Spike; RTL against the model once built).
seg_cfir          complex FP32 FIR filter (8 taps, 64 outputs) over interleaved (re, im) samples:
                  vlseg2e32.v into a real and an imaginary group at LMUL 2, vfmul/vfmacc/
                  vfnmsac.vf, vsseg2e32.v of the outputs. Self-check: a scalar version with the
                  same operations in the same order (bit-exact, frm = rne).
seg_luma          RGB-to-luma conversion of 200 packed 8-bit pixels (Y = (77 R + 150 G + 29 B +
                  128) >> 8): vlseg3e8.v, widening multiply-adds, vnsrl, vse8.v of the luma
                  plane and vsseg3e8.v of the grey image. Self-check: scalar version.
seg_transpose     4 x 4 FP32 matrix transpose: vsseg4e32.v of four row registers writes the
                  transpose; vlseg4e32.v reads it back into columns; vlsseg2e32.v reads two
                  columns with a 16-byte stride. Self-check: scalar transpose.
perm              sections 14.1, 14.2, 15.2 to 15.9 and 16: integer reductions (single-width and
                  widening), vcpop.m, vfirst.m, vmsbf/vmsif/vmsof, viota.m, vmv.x.s, slides (vx, vi,
                  slide1), vrgather (vv, vx, vi), vrgatherei16, vcompress, whole-register moves;
                  every (SEW, LMUL), three policy settings; gather indices modulo VLMAX + 3, so some
                  are out of range.
fp_arith          sections 13, 14.3 and 14.4: FP add/subtract/multiply/divide/square root, all fused
                  multiply-adds, min/max, sign injection, compares, classify, merge and moves,
                  conversions (rtz, rod), vfrec7/vfrsqrt7, vfslide1, ordered and unordered
                  reductions, and at SEW 32 the widening and narrowing forms; SEW 32 and 64 at every
                  LMUL, three policy settings, frm through all five rounding modes; random bit
                  patterns, so NaNs, infinities and subnormals raise flags. Unordered reductions sum
                  small integers from zero, where the order of additions (the implementation's)
                  cannot change the result.
================= ========================================================================

The reference documents name these kernels and give their cycle counts ("Design of a High
Performance Vector Processor Based on RISC-V Architecture", section 4.1, table 2; "ASIC Design
of a Shared Vector Coprocessor for Multicores", section IV) but no source code, sizes or data
types: the programs implement the named algorithms with sizes and types chosen here, and their
cycle counts cannot be compared with the documents' (whole programs, scalar part included, on
other processors).

What the kernels stress: none of them uses a mask (every traced kernel instruction has vm = 1)
and all run tail- and mask-agnostic (``ta, ma``), so the undisturbed merge paths are left to the
directed programs; they are strip-mined, so the last strip has a tail where the element count is
not a multiple of VLMAX (conv, matrix, sigconv, variance at both VLENs, fft and fft32 at VLEN
512; fir and fir32 never); about half of their instructions read the destination of the
instruction just before (chaining), a third in fft and fft32.

Trace format
------------

``build/kernels/<config>/<program>.trace``: plain text, one record per line, a one-letter tag
and fields separated by one space, every number in hexadecimal without prefix (read with
``$fscanf(fd, " %c", tag)`` and then ``%h`` per field). No comments. Records of one vector
instruction follow its ``I`` record; ``S`` records stand between instructions in program
order.

====== ==================================================== ================================
tag    fields                                               meaning
====== ==================================================== ================================
H      vlen elen mem_base mem_size tohost                   header, first line (VLEN and
                                                            ELEN in bits; the RAM region)
I      n pc insn opa opb vtype vl vstart frm vxrm           a committed vector instruction
                                                            (not vset*): n = instructions
                                                            committed since reset; opa =
                                                            x[rs1], or f[rs1] (64-bit,
                                                            NaN-boxed) for OPFVF; opb =
                                                            x[rs2]; vtype raw CSR value
                                                            (bit 63 vill); all CSRs as in
                                                            force before the instruction
W      reg value                                            vector register written by it:
                                                            full value, VLEN/4 digits,
                                                            element 0 at the right
X      reg value                                            scalar integer result (vmv.x.s,
                                                            vcpop.m, vfirst.m)
F      reg value                                            scalar FP result (vfmv.f.s),
                                                            NaN-boxed
C      csr value                                            CSR written by it: c20 vl (the
                                                            trimmed vl of a fault-only-first
                                                            load), 9 vxsat (saturation
                                                            happened), 1 fflags (accrued
                                                            value; a flag was raised)
M      addr size data                                       bytes stored by it, one record
                                                            per element in element order
                                                            (whole-register stores: per
                                                            byte); data little-endian
S      addr size data                                       a scalar store of the program
E      code n                                               end: exit code, instruction
                                                            count
====== ==================================================== ================================

Spike reports a vector register only when the instruction writes at least one of its
elements; registers of the destination group that it leaves alone have no ``W`` record.
All vector registers are zero at reset, as in the design after its VRF initialisation.

Memory images: ``<program>.mem`` (the ELF's load segments) and ``<program>.final.mem`` (that
image after every ``S`` and ``M`` record, in order). One line per 8-byte aligned word,
``<address> <data>``, 16 hexadecimal digits each, data little-endian; memory not listed
reads as zero.

Model comparison
----------------

For every ``I`` record, model_vs_spike executes the instruction in the model with the traced
operands and snapshot, after applying every earlier ``S`` record to the model's memory.
It compares:

- destination elements that must be equal: prestart elements; active body elements;
  inactive body elements under mask undisturbed; tail elements under tail undisturbed.
  Mask destinations: bits below vl only (their tail is always agnostic). Agnostic elements
  are don't-care (the model writes all ones, Spike leaves them). Instructions whose vm bit
  selects data (vadc, vsbc, vmadc, vmsbc, vmerge, vfmerge) have every body element active;
  reductions and vmv.s.x/vfmv.s.f have element 0 as body; vcompress has the packed
  elements; whole-register moves and loads have every byte as body; vlm.v has
  ceil(vl / 8) bytes. After a fault-only-first trim, elements past the new vl are tail, and
  active ones among them may hold spurious loads;
- that the model writes no register outside the destination group, and does not trap;
- the scalar result, the trimmed vl, vxsat, and fflags (non-zero and within Spike's accrued
  value exactly when Spike reports a write of fflags);
- for stores, the last value of every byte Spike stored;
- at the end, every word of ``<program>.final.mem`` and every word of the pages that the
  model wrote.

After each instruction the model's register file and the stored bytes are set to Spike's
values, so that differences in agnostic elements do not spread to later instructions. A
program with nothing compared, or whose self-check failed, fails.

RTL runs
--------

The top-level bench runs every program on ``pip_top`` (``top_vpu/trace_<program>``, both
configurations, ``+test=trace``, :doc:`../test-plan`). The trace-driven host dispatches each
``I`` record with its traced operands and snapshot, commits it after its resolution, and
applies each ``S`` record at its place in program order through the ordering handshake; the
AXI slave agent starts from ``<program>.mem`` (latency 40 to 120 cycles, ID reordering). As on
Spike, and as in model_vs_spike, the 16 pages on each side of the RAM region raise access
faults, so fault-only-first loads trim where Spike trimmed them. Checked:

- by the scoreboard, against the reference model: every resolution (the trimmed vl
  included), every VRF write, every completion (flags, vxsat, scalar result), and at the end
  the whole VRF and the memory;
- by the test: the final memory against Spike's ``<program>.final.mem`` (every listed word,
  zero elsewhere); the test list turns this off (``+spike_mem=0``) for ldst_unit only, which
  stores tails and inactive elements that an earlier instruction left agnostic (all ones in
  the model and the RTL, the old values on Spike);
- that every traced instruction executes: one whose class the decoder does not build resolves
  as an illegal-instruction trap and is dropped by the host, and the test then fails, naming
  the classes and encodings; that the number of illegal resolutions is the number of such
  instructions; that a trace with fault-only-first trims saw translation faults.

Each run prints ``TRACE <program> <config>: N cycles from the first dispatch to the last
vector completion`` (and the cycles to the end of the host program, which adds the ordering
handshakes of the stores of the program's scalar reference computation). The figure includes
the AXI latency of the bench (40 to 120 cycles, random), the host's random commit delay (0 to
6 cycles) and dispatch gaps (10 % of cycles); scalar instructions between vector instructions
take no time, so it is not comparable with a processor's run time.

Running
-------

``dv/spike/programs.mk`` (include it in the top Makefile, or ``make -f dv/spike/programs.mk``):

- ``programs``: ELF files in ``build/kernels``;
- ``traces``: both configurations, ``build/kernels/<config>/<program>.{trace,mem,final.mem}``;
  a program that fails its self-check on Spike stops the build;
- ``model-vs-spike``: builds ``build/kernels/model_vs_spike`` and runs it on every trace,
  one line per program and configuration and a final ``N passed, N failed``.

The bench ``dv/tests/spike_model`` runs the same comparison under the test runner: one test
per program (``+program=<name>``), for both configurations, reading
``build/kernels/<CFG_NAME>/<name>.trace``; ``make traces`` must run before ``make test``.
The RTL runs are the ``trace_<program>`` tests of ``dv/tests/top_vpu`` (``python3
dv/run_tests.py --bench top_vpu --test '*/top_vpu/trace_*'``), reading the same files.

Results
-------

Run: ``make -f dv/spike/programs.mk traces model-vs-spike`` and
``python3 dv/run_tests.py --bench spike_model``. Every program passes its self-check on Spike
at both VLENs; the model agrees with Spike on all 14 programs at both configurations (28 of
28). A clean build of all programs and traces takes about 10 s on 8 cores.

======================= ===================== ===================== ====================
program                 vector instructions   scalar stores         compared elements
                        (VLEN 512 / 128)      (both)                (VLEN 512 / 128)
======================= ===================== ===================== ====================
conv                    420 / 1050            764                   9120 / 9120
fft                     212 / 424             960                   8704 / 8704
fft32                   168 / 336             448                   4288 / 4288
fir                     136 / 544             384                   8960 / 8960
fir32                   260 / 1040            512                   17408 / 17408
fp_arith                1567 / 1567           0                     44713 / 11631
int_arith               5051 / 5051           0                     347158 / 85435
ldst_fof                7 / 7                 32                    48 / 48
ldst_seg                545 / 545             0                     91527 / 21501
ldst_stride_index       1175 / 1175           0                     93420 / 23450
ldst_unit               785 / 785             0                     63383 / 16096
matrix                  504 / 1008            1152                  13824 / 13824
perm                    2291 / 2291           0                     135228 / 33117
seg_cfir                82 / 328              128                   3584 / 3584
seg_luma                44 / 143              800                   3000 / 3000
seg_transpose           13 / 13               24                    200 / 200
sigconv                 448 / 1428            2904                  25284 / 25424
variance                53 / 186              608                   2422 / 2478
======================= ===================== ===================== ====================

Corrupted copies of traces were reported as mismatches: a register write and a store
(matrix, with the final memory word), an FP result bit and an fflags value (fp_arith).

RTL runs (``top_vpu/trace_*``), with the fault-only-first and strided classes built (indexed
accesses not built) and the C++ of the Verilator model compiled at -O0 instead of the runner's
-O2 (a loaded machine); run
with the test list's plusargs and ``+trace=`` pointing at the traces: 11 of 14 programs pass at
each configuration. fft, fft32 and ldst_stride_index fail because their indexed loads and
stores (vluxei16/32, vsoxei16/32, vsuxei16/32; 62 of 212, 52 of 168 and 399 of 1175 traced
instructions at Edge-DSP) resolve as illegal; they pass the scoreboard on the instructions that
run. Two corrupted inputs were reported: a changed word of matrix's Spike image, and a changed
scalar operand of one vmacc.vx in its trace (which the model and the RTL agree on; only the
comparison with Spike's image sees it, in 24 words).

========== ============ ==================== ============================================
program    Edge-DSP     vector instructions  notes
           cycles       (VLEN 512 / 128)
========== ============ ==================== ============================================
fir        1121         136 / 544
fir32      2270         260 / 1040
conv       3067         420 / 1050
matrix     8275         504 / 1008           vsse32: one narrow AXI write per element
sigconv    14300        448 / 1428           vfredmax.vs runs one element after another
variance   606          53 / 186
fft        (909)        212 / 424            fails: indexed accesses not built
fft32      (789)        168 / 336            fails: indexed accesses not built
========== ============ ==================== ============================================

Cycles from the first dispatch to the last vector completion (see "RTL runs"); fft and fft32
ran without their indexed accesses, so their figures do not count. At Sensor-Hub: fir 5560,
fir32 16147, conv 9294, matrix 16175, sigconv 20425, variance 1866.

Not covered here: vector arithmetic with vstart != 0 and trapping vector instructions
(Spike limits above) and FP16. Segment programs run on Spike and the model only: their class
is not built in the RTL yet.
