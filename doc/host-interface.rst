Host interface
==============

This document is the complete contract between Pipit-VPU and the host core at signal level.
It uses the port names of ``pip_top``. The host agent of the verification environment and every
test that drives ``pip_top`` are written from it. The decisions it refines are in
:doc:`architecture` (instruction life cycle, ordering and flow-control rules); the unit that
implements most of it is described in :doc:`units/hif`.

.. contents::
   :local:
   :depth: 1

Conventions
-----------

- One clock ``i_clk`` shared with the host; every signal is sampled at its rising edge. Reset
  ``i_rst_n`` is synchronous and active low.
- "Cycle t" is the clock period that ends with rising edge t. A *handshake* on a valid/ready
  pair happens in a cycle where both are high. Where a port has a valid and no ready, the
  receiver accepts every cycle in which valid is high.
- Payload signals are meaningful only in a cycle where their valid is high; they may be X
  otherwise.
- Outputs of the VPU named below as *registered* come directly from flops: they do not
  depend combinationally on any input in the same cycle.
- A host may drop ``i_disp_valid``, ``i_sreq_valid`` or ``i_ord_valid`` without a handshake
  (an access the host squashed); the VPU keeps no state of a request that was not accepted.
- "Older" and "younger" refer to the host's program order, which is dispatch order for
  vector instructions.
- Every width comes from the configuration package; the two shipped configurations give:

  ============================= ============ ============= ===========================
  constant                      Edge-DSP     Sensor-Hub    meaning
  ============================= ============ ============= ===========================
  ``VL_W``                      10           8             vl, vstart, element index
  ``IB_DEPTH``                  16           8             instruction buffer entries
  ``IB_TAG_W``                  5            4             tag: IB index plus wrap bit
  ``SCALAR_ID_W``               4            4             scalar request id
  ``VPN_W`` / ``PPN_W``         52 / 44      52 / 44       virtual / physical page number
  ``XLATE_OUTSTANDING``         4            4             translation requests in flight
  ============================= ============ ============= ===========================

Ports
-----

Dispatch (host to VPU). The struct view is ``pip_disp_t``.

======================= ===== ============ ==================================================
port                    dir   width        meaning
======================= ===== ============ ==================================================
``i_disp_valid``        in    1            an instruction is offered
``o_disp_ready``        out   1            the VPU accepts it (registered)
``o_disp_tag``          out   IB_TAG_W     tag the offered instruction gets (registered)
``i_disp_insn``         in    32           instruction bits
``i_disp_pc``           in    64           its PC (carried to bus-error logs, not interpreted)
``i_disp_opa``          in    64           x[rs1] or f[rs1] (NaN-boxed single), else 0
``i_disp_opb``          in    64           x[rs2] for strided accesses, else 0
``i_disp_vill``         in    1            vtype.vill
``i_disp_vma``          in    1            vtype.vma
``i_disp_vta``          in    1            vtype.vta
``i_disp_vsew``         in    3            vtype.vsew (0 e8 .. 3 e64)
``i_disp_vlmul``        in    3            vtype.vlmul (0..3: 1..8, 5..7: 1/8..1/2)
``i_disp_vl``           in    VL_W         vl
``i_disp_vstart``       in    VL_W         vstart
``i_disp_frm``          in    3            frm (never DYN; the value of the frm CSR)
``i_disp_vxrm``         in    2            vxrm
``i_disp_priv``         in    2            effective privilege of its memory accesses
======================= ===== ============ ==================================================

Resolution (VPU to host). Struct view ``pip_resol_t``. All outputs are registered.

======================= ===== ============ ==================================================
port                    dir   width        meaning
======================= ===== ============ ==================================================
``o_resol_valid``       out   1            one resolution is reported
``o_resol_tag``         out   IB_TAG_W     its instruction
``o_resol_kind``        out   2            0 OK (cannot trap), 1 TRAP, 2 TRIM (fault-only-first)
``o_resol_cause``       out   5            TRAP: exception cause (mcause encoding)
``o_resol_tval``        out   64           TRAP: value for xtval
``o_resol_elem``        out   VL_W         TRAP: element index k; TRIM: the trimmed vl
======================= ===== ============ ==================================================

Commit and flush (host to VPU). Both are always accepted.

======================= ===== ============ ==================================================
port                    dir   width        meaning
======================= ===== ============ ==================================================
``i_commit_valid``      in    1            commit the oldest uncommitted instruction
``i_flush_valid``       in    1            kill ``i_flush_tag`` and every younger instruction
``i_flush_tag``         in    IB_TAG_W     oldest instruction to kill
======================= ===== ============ ==================================================

Completion (VPU to host). Struct view ``pip_cpl_t``. Registered; never back-pressured.

======================= ===== ============ ==================================================
port                    dir   width        meaning
======================= ===== ============ ==================================================
``o_cpl_valid``         out   1            one instruction completed
``o_cpl_tag``           out   IB_TAG_W     its tag
``o_cpl_partial``       out   1            it trapped at element k: elements [vstart, k) done
``o_cpl_fflags``        out   5            OR of the exception flags it raised (NV DZ OF UF NX)
``o_cpl_vxsat``         out   1            it saturated at least one element
``o_cpl_xres_valid``    out   1            it returns a scalar result
``o_cpl_xres``          out   64           vmv.x.s, vcpop.m, vfirst.m: x[rd]; vfmv.f.s: f[rd]
======================= ===== ============ ==================================================

Scalar arithmetic port. Struct views ``pip_sreq_t`` and ``pip_srsp_t``.

======================= ===== ============ ==================================================
port                    dir   width        meaning
======================= ===== ============ ==================================================
``i_sreq_valid``        in    1            a scalar F, D or M operation is offered
``o_sreq_ready``        out   1            the VPU accepts it (registered)
``i_sreq_id``           in    SCALAR_ID_W  request id, returned with the response
``i_sreq_op``           in    6            operation (``pip_sop_e``)
``i_sreq_fmt_d``        in    1            FP format: 1 double, 0 single
``i_sreq_int_fmt``      in    2            conversions: 0 W, 1 WU, 2 L, 3 LU
``i_sreq_word``         in    1            M: the 32-bit ``*W`` form
``i_sreq_rm``           in    3            rounding mode, resolved (never DYN)
``i_sreq_a``            in    64           rs1 / fs1
``i_sreq_b``            in    64           rs2 / fs2
``i_sreq_c``            in    64           fs3
``o_srsp_valid``        out   1            one response (never back-pressured)
``o_srsp_id``           out   SCALAR_ID_W  id of the request it answers
``o_srsp_result``       out   64           result (single-precision results NaN-boxed)
``o_srsp_fflags``       out   5            exception flags of this operation
======================= ===== ============ ==================================================

``i_sreq_op`` codes (``pip_sop_e``): 0 FADD, 1 FSUB, 2 FMUL, 3 FDIV, 4 FSQRT, 5 FMADD, 6 FMSUB,
7 FNMSUB, 8 FNMADD, 9 FSGNJ, 10 FSGNJN, 11 FSGNJX, 12 FMIN, 13 FMAX, 14 FEQ, 15 FLT, 16 FLE,
17 FCLASS, 18 FCVT to integer, 19 FCVT from integer, 20 FCVT between S and D, 21 MUL, 22 MULH,
23 MULHSU, 24 MULHU, 25 DIV, 26 DIVU, 27 REM, 28 REMU. Codes 29 to 63 are reserved and must not
be sent.

Ordering handshake.

======================= ===== ============ ==================================================
port                    dir   width        meaning
======================= ===== ============ ==================================================
``i_ord_valid``         in    1            a scalar memory access asks to proceed
``i_ord_store``         in    1            1: store or AMO; 0: load
``i_ord_tag``           in    IB_TAG_W     youngest vector instruction dispatched before it
``o_ord_ready``         out   1            the access may proceed
======================= ===== ============ ==================================================

Translation port (VPU to the host MMU). Struct views ``pip_xreq_t`` and ``pip_xrsp_t``.

======================= ===== ============ ==================================================
port                    dir   width        meaning
======================= ===== ============ ==================================================
``o_xreq_valid``        out   1            a translation is requested
``i_xreq_ready``        in    1            the MMU accepts it
``o_xreq_vpn``          out   VPN_W        virtual page number (4 KiB pages)
``o_xreq_store``        out   1            1: store access, 0: load access
``o_xreq_priv``         out   2            effective privilege (0 U, 1 S, 3 M)
``i_xrsp_valid``        in    1            one response, in request order
``i_xrsp_ppn``          in    PPN_W        physical page number
``i_xrsp_page_fault``   in    1            page fault
``i_xrsp_access_fault`` in    1            access fault (PMP or PMA)
``i_xrsp_idempotent``   in    1            0: device page (no speculative or repeated access)
``i_xrsp_cacheable``    in    1            drives the AXI AxCACHE attribute
======================= ===== ============ ==================================================

Status.

======================= ===== ============ ==================================================
port                    dir   width        meaning
======================= ===== ============ ==================================================
``o_mem_idle``          out   1            no vector memory instruction in flight (registered)
``i_quiesce_req``       in    1            stop dispatch and drain
``o_quiesce_ack``       out   1            drained (registered)
======================= ===== ============ ==================================================

``i_quiesce_req`` is also reachable through the control block's register (see
:doc:`integration`); the VPU uses the OR of the pin and the register bit.

Instruction tags
----------------

Every dispatched instruction gets a tag of ``IB_TAG_W`` bits: its instruction buffer (IB)
index in the low ``IB_TAG_W - 1`` bits and a wrap bit on top. Tags are counted in dispatch
order: after reset the first dispatch gets tag 0, each handshake gets the next tag (modulo
``2 * IB_DEPTH``). ``o_disp_tag`` always shows the tag that the next handshake gets, so the host
need not count. A flush of tag F rewinds the counter: the next dispatch after the flush gets
tag F again.

Every port that names an instruction (resolution, completion, flush, ordering) uses this tag.
Tags of instructions in flight (in the IB or executing) are unique: the VPU holds at most
``IB_DEPTH`` instructions in the IB and at most ``SB_DEPTH <= IB_DEPTH`` executing, and frees
an executing one before its tag comes round again.

Dispatch
--------

The host dispatches every vector instruction in program order: OP-V (major opcode 1010111)
except vset{i}vl{i}, and LOAD-FP/STORE-FP with a vector width (width field 000, 101, 110,
111). vset* never reach the VPU; the host executes them and sends the resulting vtype and vl
with every later instruction. Dispatch is speculative: the host may dispatch an instruction
before it knows that it will execute it.

The snapshot is the architectural state the instruction executes with: vtype (vill, vma,
vta, vsew, vlmul), vl, vstart, frm, vxrm, and ``i_disp_priv``, the effective privilege of data
accesses (MPRV and MPP already applied by the host). ``i_disp_opa`` is x[rs1] (base address of
memory accesses, scalar operand of .vx forms) or f[rs1] (scalar operand of .vf forms,
single-precision values NaN-boxed); ``i_disp_opb`` is x[rs2] for strided accesses. Fields an
instruction does not use are ignored.

Rules:

- ``o_disp_ready`` is registered. It is low while the IB is full, while the register-file
  initialization after reset runs, and from the cycle after ``i_quiesce_req`` rises until the
  cycle after it falls.
- A handshake in cycle t writes the entry; the host may offer the next instruction in cycle
  t+1. Dispatch sustains one instruction per cycle.
- An instruction dispatched in the same cycle as a flush is killed by that flush (it is
  younger than every instruction in the IB); its tag is given again by the next handshake.
- The host drains its own older scalar stores to memory before it dispatches a vector memory
  instruction. The VPU's memory port is not coherent with the host's caches in this release:
  software keeps shared data uncached in the host or cleans it.

Resolution
----------

For every dispatched instruction that is not killed, the VPU reports exactly one resolution,
in program order, at most one per cycle:

- **OK** (``o_resol_kind`` = 0): the instruction cannot trap. ``cause``, ``tval`` and
  ``elem`` are 0.
- **TRAP** (1): the instruction traps. For an illegal instruction: ``cause`` = 2, ``tval`` =
  the instruction bits zero-extended, ``elem`` = its vstart. For a memory instruction:
  ``cause`` = 4 or 6 (load or store address misaligned), 5 or 7 (access fault), 13 or 15
  (page fault); ``elem`` = k, the first element in element order, at or after vstart and
  below vl, that is active (unmasked) and faults; ``tval`` = the virtual address of element k.
  An element that is misaligned reports the misaligned cause whatever its translation gives.
- **TRIM** (2): a fault-only-first load whose first faulting active element k is not element
  0: ``elem`` = k, the trimmed vl. It does not trap. A fault at element 0 is a TRAP.

Arithmetic, permute and illegal instructions resolve after decode, four cycles after their
dispatch handshake at the earliest. Legal memory instructions resolve after the translation
of every page they touch (and, for strided and indexed accesses, the check of every element),
so their resolution waits for the translation port. A resolution is shown in the cycle after
it is known when every older resolution has been shown in an earlier cycle; otherwise it
follows the older ones, one per cycle.

A resolution of an instruction that is killed in the same cycle may still be shown in that
cycle; the host ignores it. No resolution of a killed instruction is shown after the flush
cycle.

Commit
------

``i_commit_valid`` commits the oldest dispatched instruction that is neither committed nor
killed (it carries no tag). A commit in cycle t is legal when that instruction's resolution
has been shown in cycle t or earlier, and the resolution is not an illegal-instruction trap.
The host commits in program order, at most one per cycle, when it knows that the instruction
executes:

- OK: the instruction executes over [vstart, vl).
- TRIM: it executes over [vstart, elem), and the host writes ``elem`` to its vl CSR.
- TRAP of a memory instruction: committed as *partial*. It executes elements [vstart, k)
  only, nothing at or past k changes (tail included), and it still completes, with
  ``o_cpl_partial`` = 1. The host then takes the trap with vstart = k, cause and tval as
  resolved. With k = vstart nothing executes and a completion still comes.
- TRAP of an illegal instruction: never committed; the host flushes it (and everything
  younger) and takes the illegal-instruction exception.

A host that does not take a resolved memory trap (for example because an interrupt is taken
first) flushes the instruction instead of committing it; the instruction then has no effect.

Killed instructions and instructions that the host flushes later cannot be committed. After
a trap or a trim the host also flushes every younger instruction that it dispatched with an
out-of-date snapshot: an instruction younger than a fault-only-first load must carry the
trimmed vl, so the host either stalls dispatch behind an unresolved fault-only-first load or
flushes and re-dispatches the younger instructions after the TRIM.

Flush
-----

``i_flush_valid`` with ``i_flush_tag`` = F kills F and every younger instruction, in one
cycle. F must name an instruction that is dispatched and neither committed nor killed, where
a commit in the same cycle counts as older (it is applied first), or F must equal
``o_disp_tag`` (the flush kills nothing but an instruction dispatched in the same cycle).
Killed instructions are never issued, never complete and never change architectural state;
their outstanding memory reads drain silently inside the VPU. From the cycle after the flush
``o_disp_tag`` = F.

A flush and a dispatch in the same cycle: the dispatched instruction is killed. A flush and a
commit in the same cycle: the commit applies to the oldest uncommitted instruction, which
must be older than F.

Completion
----------

Every committed instruction completes exactly once, in program order (tag order), at most one
per cycle: ``o_cpl_valid`` with its tag, the OR of the fflags and of vxsat raised by its
executed elements, and for vmv.x.s, vfmv.f.s, vcpop.m and vfirst.m the scalar result
(``o_cpl_xres_valid`` = 1; vfmv.f.s at SEW=32 returns the value NaN-boxed). vl = 0 or vstart
>= vl still completes (vmv.x.s and vfmv.f.s return element 0 even then; vcpop.m returns 0 and
vfirst.m returns -1 when vl = 0). A partial instruction completes with ``o_cpl_partial`` = 1
and the flags of elements [vstart, k).

A completed load has written all its elements to the register file. A completed store has
read all its data and has sent every W beat of its writes; its write responses may still be
outstanding (see the ordering handshake). The host sets vstart = 0 for every instruction that
completes without ``o_cpl_partial``.

CSR rules for the host
----------------------

- The host merges ``o_cpl_fflags`` into fflags and ``o_cpl_vxsat`` into vxsat in completion
  order. A read or write of fflags, frm, fcsr, vxsat, vxrm or vcsr waits until every older
  dispatched vector instruction has completed or been killed.
- vl, vtype and vstart travel in the snapshot; the host updates its own copies (vl from a
  TRIM, vstart from a TRAP) and needs no hold for them.
- A change of satp, of mstatus.SUM, MXR or MPRV (or of the privilege that MPRV selects), and
  sfence.vma, wait until ``o_mem_idle`` is high in a cycle after the dispatch of the last
  vector memory instruction, and no vector memory instruction is dispatched until the change
  is complete.

Scalar arithmetic port
----------------------

Every F and D computational instruction and every M instruction of the host can execute in
lane 0 of the VPU's shared arithmetic cluster. Requests never enter the IB and are not
speculative: the host sends an operation it will execute.

- Request: valid/ready. ``i_sreq_rm`` is the resolved rounding mode (the host replaces DYN by
  frm). Single-precision operands are NaN-boxed in the 64-bit operands; an operand that is not
  properly NaN-boxed is taken as the canonical NaN. ``i_sreq_fmt_d`` is the format; for
  SOP_FCVT_F2F it is the destination format. Integer-to-FP conversions take the integer in
  ``i_sreq_a``.
- Response: ``o_srsp_valid`` with the request's id, one per request, never back-pressured.
  Responses may return out of request order (divide and square root are iterative). The host
  uses an id at most once among outstanding requests. The host merges ``o_srsp_fflags`` into
  fflags in its own program order.
- Acceptance: ``o_sreq_ready`` is registered and high when the port's input register is free
  in that cycle; with requests for pipelined units (FP add/multiply/fused, FP miscellaneous,
  integer multiply) the port takes one request per cycle, except that a request whose unit's
  channel had the scalar slot in the cycle before waits one cycle (vector work keeps at least
  every other slot). Divide, remainder and square root go to lane 0's iterative divider, one at
  a time: a second one waits in the port's divider request register until the divider has
  answered the first, and a third one waits in the input register, where it also holds back
  the requests after it.
- Latency: ``o_srsp_valid`` comes 8 cycles after the request handshake for an operation of a
  pipelined unit (9 when it waited one cycle for its slot), under any vector load; divide,
  remainder and square root take the divider's time (:doc:`units/cluster`, "Scalar port").
  A fused multiply-add therefore completes within 9 cycles of its request handshake under
  full vector load.

Ordering handshake
------------------

A scalar memory access of the host asks before it accesses memory:

- Scalar load (``i_ord_store`` = 0): proceeds when every older vector store has received all
  its write responses (B).
- Scalar store or AMO (``i_ord_store`` = 1): proceeds when every older vector store has
  received all its write responses and every older vector load has received all its data.

"Older" is given by ``i_ord_tag`` = T, the tag of the youngest vector instruction (of any
kind) that the host dispatched before the scalar access. Uncommitted older stores count (the
access waits until the host commits them and they are written); killed instructions and
instructions younger than T do not, so the handshake cannot deadlock an in-order host.

Rules and timing:

- The host holds ``i_ord_valid``, ``i_ord_store`` and ``i_ord_tag`` stable until the
  handshake (``i_ord_valid`` and ``o_ord_ready`` high), or withdraws the request when it
  squashes the access. The VPU keeps no state of a request.
- ``o_ord_ready`` is high only in a cycle where the condition holds for the presented
  request; it rises at most 2 cycles after the condition holds and every older vector store
  (for a scalar store also every older vector load) has completed.
- T may name an instruction that has already completed. The VPU waits for the write responses
  of every completed vector store (a completed store is committed, so with in-order commit it
  is older than the scalar access), never for an uncompleted instruction younger than T.
- A tag names the instruction most recently dispatched with it. The host may dispatch a tag
  again once its instruction has completed (see "Instruction tags"), also while the VPU still
  waits for that instruction's write responses; nothing left of the completed instruction ends
  the wait for the new one: a new vector store with that tag, at or older than T, holds the
  access until the host has committed it and it has received all its write responses, and a new
  vector load with that tag holds a scalar store until it has received all its data.
- While a request is pending, the host dispatches at most ``IB_DEPTH`` further vector
  instructions after T, so that T is not given to a younger instruction.
- The host may skip the handshake in a cycle where ``o_mem_idle`` is high, provided it has
  dispatched no vector memory instruction in that cycle.

Translation port
----------------

The VPU translates every 4 KiB page its memory instructions touch through the host MMU:

- Request: valid/ready, ``o_xreq_vpn``, ``o_xreq_store``, ``o_xreq_priv`` (from the
  instruction's snapshot). The MMU applies the host's current satp, SUM and MXR, checks
  permissions for the access type and privilege, and checks PMP and PMA.
- Response: ``i_xrsp_valid`` for one request, in request order, never back-pressured (the VPU
  accepts a response in every cycle). At most ``XLATE_OUTSTANDING`` requests are outstanding:
  the VPU never has more accepted requests without a response. Response latency is not
  limited. With satp in Bare mode the MMU returns ppn = vpn (truncated to ``PPN_W`` bits) with
  the PMP/PMA result.
- ``i_xrsp_page_fault`` and ``i_xrsp_access_fault``: the page cannot be accessed (page fault
  takes precedence if both are set). ``i_xrsp_idempotent`` = 0 marks a device page: the VPU
  accesses it only after commit. Strided (other than strided segment) and indexed accesses
  reach it in element order, once per element. Span loads (unit-stride, mask, whole-register,
  unit-stride segment) and strided and indexed segment loads read whole beats of a device page:
  inactive elements and the bytes beside the elements are read too, and a partial span load
  whose first page faults still reads its device second page after commit (both listed as not
  yet built in the known-issues list). ``i_xrsp_cacheable``
  selects the AXI AxCACHE attribute.
- Requests are speculative: they are made before commit and for instructions that may be
  killed; the MMU answers every accepted request. The MMU performs no architectural side
  effect for a request that would not be allowed for a speculative access (it reports a page
  fault where a PTE A or D bit would have to be set, as Svade specifies, or it handles the
  update as its privileged architecture allows).

Memory idle
-----------

``o_mem_idle`` is registered. It is low from the cycle after the dispatch handshake of a
vector memory instruction (LOAD-FP/STORE-FP with a vector width, legal or not) until the
instruction has left the IB and the LSU has nothing outstanding: no translation request, no
AXI transaction (including reads of killed loads), no write response. It rises at the
earliest one cycle after the last of these ends.

Quiesce
-------

While ``i_quiesce_req`` is high the VPU stops dispatch (``o_disp_ready`` low from the next
cycle) and drains. ``o_quiesce_ack`` (registered) is high in the cycle after a cycle in which
the request is high, the IB is empty and accepts no dispatch, no instruction executes and the
LSU is idle; it falls in the cycle after the request falls. Uncommitted instructions in the IB
do not drain by themselves: the host commits or flushes them (commit, flush, resolution and
completion keep
working during a quiesce request). The scalar port keeps accepting and answering requests
during a quiesce request; ``o_quiesce_ack`` also waits for a cycle in which the scalar port
holds no request and has none in flight, and the arithmetic channels hold nothing.

Reset
-----

While ``i_rst_n`` is low every instruction, outstanding request and counter of the VPU is
cleared; the next dispatch gets tag 0. The host resets its side of every port in the same
cycles: it forgets dispatched instructions, translation requests and scalar requests, and
sends no translation or scalar response for requests made before reset. After reset
``o_disp_ready`` stays low until the register-file initialization has run (``BANK_ROWS``
cycles, see :doc:`architecture`).

Cycle examples
--------------

Columns are cycles; values are sampled at the end of each cycle. ``-`` is don't-care or 0.

Dispatch and resolution of three arithmetic instructions (tags 0..2), back to back, then
commit. The IB was empty and the decoder idle:

====================== ==== ==== ==== ==== ==== ==== ==== ====
cycle                  0    1    2    3    4    5    6    7
====================== ==== ==== ==== ==== ==== ==== ==== ====
i_disp_valid           1    1    1    0    0    0    0    0
o_disp_ready           1    1    1    1    1    1    1    1
o_disp_tag             0    1    2    3    3    3    3    3
o_resol_valid          0    0    0    0    1    1    1    0
o_resol_tag            -    -    -    -    0    1    2    -
o_resol_kind           -    -    -    -    OK   OK   OK   -
i_commit_valid         0    0    0    0    1    1    1    0
====================== ==== ==== ==== ==== ==== ==== ==== ====

The commits in cycles 4, 5 and 6 are legal because each commits an instruction whose
resolution is shown in the same cycle. Completions follow after execution, in tag order.

IB full (Sensor-Hub, ``IB_DEPTH`` = 8, entries 0..7 dispatched, none issued yet). The
instruction with tag 0 leaves the IB at the issue handshake in cycle 20:

====================== ==== ==== ==== ====
cycle                  19   20   21   22
====================== ==== ==== ==== ====
o_disp_ready           0    0    1    0
i_disp_valid           1    1    1    1
o_disp_tag             8    8    8    9
====================== ==== ==== ==== ====

Flush of tags 2 and younger (tags 0..4 dispatched, 0 and 1 committed) with a dispatch in the
same cycle, which is killed too:

====================== ==== ==== ==== ====
cycle                  10   11   12   13
====================== ==== ==== ==== ====
i_flush_valid          0    1    0    0
i_flush_tag            -    2    -    -
i_disp_valid           0    1    1    0
o_disp_tag             5    5    2    3
====================== ==== ==== ==== ====

The dispatch of cycle 11 (tag 5) is killed; the dispatch of cycle 12 gets tag 2. A
resolution of tag 2, 3 or 4 may be shown in cycle 11, never from cycle 12 on (until the new
tag 2 resolves).

Memory trap and partial commit. Tag 6 is a vle32.v with vstart = 0 whose element 5 lies on a
faulting page; tag 7 is younger:

====================== ==== ==== ==== ==== ====
cycle                  40   41   42   43   44
====================== ==== ==== ==== ==== ====
o_resol_valid          1    0    0    0    0
o_resol_tag            6    -    -    -    -
o_resol_kind           TRAP -    -    -    -
o_resol_cause          13   -    -    -    -
o_resol_elem           5    -    -    -    -
i_commit_valid         1    0    0    0    0
i_flush_valid          1    0    0    0    0
i_flush_tag            7    -    -    -    -
====================== ==== ==== ==== ==== ====

Tag 6 executes elements 0..4 and later completes with ``o_cpl_partial`` = 1; the host takes
the load page fault with vstart = 5 and tval = ``o_resol_tval`` of cycle 40.

Illegal instruction. Tag 3 resolves as TRAP with cause 2 in cycle 20; the host flushes it
(and everything younger) and takes the exception; it does not commit it:

====================== ==== ==== ====
cycle                  20   21   22
====================== ==== ==== ====
o_resol_valid          1    0    0
o_resol_tag            3    -    -
o_resol_kind           TRAP -    -
o_resol_cause          2    -    -
i_flush_valid          0    1    0
i_flush_tag            -    3    -
o_disp_tag             6    6    3
====================== ==== ==== ====

Ordering handshake: a scalar load after vector store tag 9, whose last write response arrives
in cycle 61, so that the condition holds from cycle 62 (the VPU's ready is shown two cycles
later, the most the rule above allows: the VPU registers the write response at its AXI port and
registers its answer):

====================== ==== ==== ==== ==== ==== ====
cycle                  60   61   62   63   64   65
====================== ==== ==== ==== ==== ==== ====
i_ord_valid            1    1    1    1    1    0
i_ord_store            0    0    0    0    0    -
i_ord_tag              9    9    9    9    9    -
o_ord_ready            0    0    0    0    1    -
====================== ==== ==== ==== ==== ==== ====

Translation: two requests accepted back to back, responses in order (the second request waits
one cycle for the MMU):

====================== ==== ==== ==== ==== ==== ====
cycle                  0    1    2    3    4    5
====================== ==== ==== ==== ==== ==== ====
o_xreq_valid           1    1    1    0    0    0
i_xreq_ready           1    0    1    -    -    -
o_xreq_vpn             A    B    B    -    -    -
i_xrsp_valid           0    0    0    1    0    1
i_xrsp_ppn             -    -    -    PA   -    PB
====================== ==== ==== ==== ==== ==== ====

Quiesce with one committed instruction in flight:

====================== ==== ==== ==== ==== ==== ==== ====
cycle                  0    1    2    ..   k    k+1  k+2
====================== ==== ==== ==== ==== ==== ==== ====
i_quiesce_req          1    1    1    1    1    0    0
o_disp_ready           1    0    0    0    0    0    1
o_quiesce_ack          0    0    0    0    1    1    0
====================== ==== ==== ==== ==== ==== ==== ====

``o_quiesce_ack`` rises in cycle k, one cycle after the first cycle in which the IB was empty,
no instruction executed and the LSU was idle; it falls in cycle k+2, the cycle after the request
fell, and ``o_disp_ready`` rises in cycle k+2 (IB not full, initialization done).

Illegal uses by the host and their outcome
------------------------------------------

In simulation every case marked *assertion* fires a concurrent assertion in ``pip_hif`` (or
the unit named); the hardware behaviour given is what happens with assertions off, and the
VPU stays consistent.

============================================== ===========================================
host action                                    outcome
============================================== ===========================================
commit with no uncommitted instruction, or     assertion; the commit is ignored
before the oldest one's resolution was shown
commit of an illegal-instruction trap          assertion; the commit is ignored, the entry
                                               stays at the head (blocking issue) until it
                                               is flushed
flush of a committed, killed or never          assertion; the flush is ignored
dispatched tag (other than ``o_disp_tag``)
flush of the instruction committed in the      assertion; the commit applies, the flush is
same cycle                                     ignored
commit of a memory trap the host does not      the elements [vstart, k) execute; the host's
take                                           architectural state then disagrees with the
                                               VPU's (not detectable by the VPU)
dispatch of a non-vector instruction or vset*  resolves as an illegal-instruction trap
snapshot with vill, reserved vsew/vlmul,       resolves as an illegal-instruction trap (vill,
vl > VLMAX, or vstart >= VLMAX of the          vtype and vl only for instructions that depend
instruction                                    on vtype)
CSR access without waiting for older vector    flags may be merged out of order; the VPU is
completions                                    not affected
satp/SUM/MXR/MPRV change or sfence.vma while   translations of in-flight instructions may
``o_mem_idle`` is low                          use either state
vector memory instruction dispatched before    memory order between them is undefined for
older scalar stores drained                    overlapping addresses
``i_ord_tag`` naming an instruction more than  no ordering guarantee for that access (it
``IB_DEPTH`` dispatches older while pending,   may proceed early or wait for younger
or a killed or never dispatched instruction    instructions); no VPU state is affected
translation response with none outstanding     assertion in ``pip_lsu``; ignored
scalar request id reused while outstanding     responses cannot be told apart (assertion in
                                               ``pip_cluster_sport``)
quiesce requested while uncommitted entries    ``o_quiesce_ack`` stays low until the host
are never committed or flushed                 commits or flushes them
============================================== ===========================================

Not built in this release step
------------------------------

Every instruction class of the decoder is built (see :doc:`units/dec`, "Built classes"); what is
not built yet is in the known-issues list.
