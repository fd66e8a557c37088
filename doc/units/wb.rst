Writeback (WB)
==============

``pip_wb`` collects the results of the five result sources (ARITH0, ARITH1, ARITH2, PERM, LSU),
writes them into the VRF through four write channels, reports write progress to the
scoreboard, and retires instructions in program order with their completion (tag, partial,
fflags, vxsat, scalar result) to the host.

Files, in compile order (``rtl/wb/wb.f``): ``rtl/wb/pip_wb_resq.sv`` (result queue of one
source), ``rtl/wb/pip_wb_retire.sv``, ``rtl/wb/pip_wb.sv`` (top). Common cells used:
``pip_arb_age``, ``pip_secded_enc``.

Ports
-----

Clock ``i_clk``, reset ``i_rst_n``. Arrays are unpacked. Every field of a struct other than
``valid`` is undefined while ``valid`` is low (``o_cpl`` while ``o_cpl_valid`` is low,
``o_retire_sb`` is the retire pointer).

Result sources (index = ``pip_unit_e``: 0 ARITH0, 1 ARITH1, 2 ARITH2, 3 PERM, 4 LSU)

=================== ===== ================ ===============================================
port                dir   type             meaning
=================== ===== ================ ===============================================
i_res[NRES]         in    pip_res_t        token, pushed when ``valid`` is high; no ready
o_res_credit[NRES]  out   logic            one pulse per token that left the queue
=================== ===== ================ ===============================================

VRF and scoreboard

=================== ===== ================ ===============================================
o_vrf_wr[NWCH]      out   pip_vrf_wr_t     write of channel c, always to bank c
                                           (registered)
o_wprog[NWCH]       out   pip_wprog_t      write progress of channel c (registered), in
                                           the cycle of the VRF write
i_alloc             in    pip_alloc_t      allocation broadcast of the scheduler
i_sb_head           in    pip_sbid_t       scoreboard entry of the oldest executing
                                           instruction
o_retire_valid      out   logic            the head instruction retires this cycle
o_retire_sb         out   pip_sbid_t       its scoreboard entry
=================== ===== ================ ===============================================

Host completion

=================== ===== ================ ===============================================
o_cpl_valid         out   logic            completion (registered), one per cycle at most
o_cpl               out   pip_cpl_t        tag, partial, fflags, vxsat, xres_valid, xres
=================== ===== ================ ===============================================

Test (from the top-level scan and MBIST port)

=================== ===== ================ ===============================================
i_scan_en           in    logic            scan shift: the queue bodies hold their contents
i_mbist_en          in    logic [NRES-1:0] MBIST access to the body of queue s (one-hot or
                                           zero, assertion); top-level RAM select
                                           ``MBIST_SEL_RDB + 1 + s``
i_mbist_we          in    logic            1 write, 0 read
i_mbist_addr        in    logic [7:0]      body row in the low bits, word slice above it
i_mbist_wdata       in    logic [MBIST_W]  write data, repeated over the body word
o_mbist_rdata       out   logic [MBIST_W]  read slice of the queue of the last MBIST access
                                           that selected a queue, the cycle after the read
=================== ===== ================ ===============================================

An MBIST access owns the body's wrapper; the queue's control state does not take part, so
MBIST runs with the unit idle and is followed by a reset. The body word (139 to 145 bits at
Sensor-Hub, 270 to 276 at Edge-DSP) is wider than the top-level MBIST port (128, 256): the
wrapper's MBIST word is ``min(record, MBIST_W)`` bits and the slice bit above the row selects
which part a read returns (the common-cells specification, "RAM wrappers").

``pip_alloc_t`` needs the field ``partial`` (the instruction trapped at element k and executes
``[vstart, k)`` only) so that the completion can report it; the scheduler copies it from
``pip_iss_t.partial``.

Result queues and credits
-------------------------

Each source s has a queue of ``pip_pkg::resq_depth(s)`` tokens and holds that many credits (its
own ``pip_credit_cnt``; the sequencers' and PERM's ``RES_CREDITS`` default to it). A source
spends one credit for every token it will push, and gets one back for every pulse of
``o_res_credit[s]``. A token is pushed in every cycle where ``i_res[s].valid`` is high; there is
no ready. A push into a full queue is a design error (assertion); the token is then lost.

**Depth = credit loop.** A credit taken in cycle x comes back as follows: the token is pushed in
x + d(s) (d: the source's delay from taking the credit to ``i_res[s].valid``), is a queue head
and is granted in x + d + 1 when no older head waits on its bank, ``o_res_credit[s]`` pulses in
x + d + 2 and the source's counter shows it from x + d + 3. The loop is T(s) = d(s) + 3 cycles,
and C credits sustain min(1, C / T) tokens per cycle. Every queue is sized to its loop, so each
source can send one token per cycle:

========== =========================================================== ===== =========
source     d(s): credit taken to push (the source's specification)     T(s)  depth
========== =========================================================== ===== =========
ARITH0     credit at the alignment stage a, token a + 2 + L, L = 2      7     7
ARITH1     as ARITH0, L = 3 (multiplier; the iterative divider holds    8     8
           its channel, so its loop does not limit)
ARITH2     as ARITH0, L = 5 (FMA, FP misc)                              10    10
PERM       credit at launch h, token h + 1 + ``VRF_RD_LAT`` + 5         12    12
           (slides and vcompress; gathers h + 1 + ``VRF_RD_LAT`` + 2)
LSU        credit in c, token registered into ``o_res`` in c + 1        4     4
========== =========================================================== ===== =========

The constants are ``RESQ_DEPTH_A0`` = 7, ``RESQ_DEPTH_A1`` = 8, ``RESQ_DEPTH_A2`` = 10,
``RESQ_DEPTH_PERM`` = ``VRF_RD_LAT`` + 9 = 12 and ``RESQ_DEPTH_LSU`` = 4 in ``pip_pkg``, the same
at both configurations (the loops do not depend on the lane count). PERM's 12 credits cover its
12-cycle loop, so a slide or vcompress step stream is not limited by credits (one token per
cycle, above the 0.9 EG per cycle the architecture asks for at LMUL 8); with the former 8 it
sent at most 8 tokens per 12 cycles. A token that waits w cycles for its write channel (older
heads on its bank) lengthens that credit's loop by w; those cycles are write-port cycles the
older instructions use, so no depth above the loop buys bandwidth that the banks have.

**What a queue stores.** The merge rule is applied at the push (below), so a queue entry holds
a ``pip_wb_tok_t``: ``sb_id``, ``word``, ``lane_we``, the merged lane words, ``last``, and
``fflags``/``vxsat`` only for the sources that set them (``pip_pkg::res_has_fflags``: ARITH1,
ARITH2, PERM; ``res_has_vxsat``: ARITH0, ARITH1). The other sources must send those fields as
zero (assertion). ``old``, ``be_new`` and ``be_one`` are not stored. ``xres`` travels in lane 0
of the data of a token without lane writes (vmv.x.s, vfmv.f.s, vcpop.m and vfirst.m write no
vector register); a token with a lane write must have ``xres`` = 0 (assertion). Stored bits
per token, without and with both flag fields: 139 and 145 at Sensor-Hub, 270 and 276 at
Edge-DSP (the former queues stored 370 and 661).

**Queue structure** (``pip_wb_resq``): a head and a body of ``depth - 1`` words in the two-port RAM
wrapper ``pip_ram_1r1w``, which builds it from flops or macros by its rule (the common-cells
specification, "Flop or macro"): ARITH2's and PERM's bodies (9 and 11 words) in four copies of
fakeregfile_32x46 at Sensor-Hub and six at Edge-DSP, ARITH1's (7 words) in six at Edge-DSP; the
other bodies in flops. Every body has its MBIST route (see "Ports"). With a macro body, a head
taken from the body is the macro's read data (218 ps after the clock, its Liberty file) behind the
head's 2:1 select, 110 to 150 ps later than a flop read register; the allocation stage that reads
it had +934 ps before placement (:doc:`syn`, "Results"). A token pushed while the queue is empty,
or while its only token leaves, is loaded into a bypass register and is the head in the next cycle;
any other push writes the body. When the head leaves and the body holds tokens, the oldest body
word is read into the wrapper's read register, which is the head in the next cycle. The head is
thus the bypass register or the RAM read register behind one 2:1 select, and there is no
multiplexer or shift path per entry. A push and a pop in the same cycle are both served, also when
the queue is full (the body reads the oldest word in the cycle it writes the newest to the same
address, and the wrapper returns the old word). Reset clears the control state (head valid, head
source, pointers, body count); the bypass register and the body have none.

A token pushed in cycle t is a queue head from cycle t+1. Only the head of a queue can be
written, so the tokens of a source are written in push order.

Write-channel allocation (cycle a)
----------------------------------

- Channel c serves bank c (``NWCH`` = ``NBANKS`` = 4). A head with ``word[1:0] == c``
  requests channel c, whether or not it writes a lane.
- Age: ``age(s) = (head(s).sb_id - i_sb_head) mod SB_DEPTH``. Channel c takes the requesting
  head of the smallest age, ties to the lower source index. The granted heads leave their
  queues in cycle a (at most one per source, because a head requests one channel; at most
  four per cycle).
- The oldest instruction's head therefore always wins its channel; a younger head on the same
  bank waits one cycle per older head.
- A completion token (``lane_we`` all zero) occupies its channel in cycle a like a write, so
  a younger head of the same bank waits; it writes nothing.

Merge (at the push) and encode (cycle a, registered to a+1)
-----------------------------------------------------------

For every byte j of lane L of a pushed token:

``new[L][j] = be_new[L][j] ? data[L][j] : (be_one[L][j] ? 8'hFF : old[L][j])``

The merge is applied when the token enters its queue (the source's token register, two select
levels, the queue's write port), not after the write-channel allocation: the result is the same,
since a token's fields do not change in the queue, and the queue stores one lane word instead of
data, old word and two byte-enable sets. The producer computes the byte enables (see the
architecture, "Writeback"); the writeback applies them as given. Lanes whose ``lane_we`` is
clear are not written (their codeword is don't-care).

In cycle a the granted head's lane words are encoded by ``pip_secded_enc`` (data in [63:0],
check bits in [71:64]) into the channel register. The stage before the VRF write thus holds:
the head select (2:1), the bank compare and the age subtraction, ``pip_arb_age`` (one
``SB_IDX_W``-bit compare and a log2(NRES) AND tree), the one-hot select of up to NRES heads and
the SECDED encode (an XOR tree of about 30 inputs per check bit); its synthesized slack is in
:doc:`syn`.

Write cycle (a+1)
-----------------

- ``o_vrf_wr[c]``: ``valid`` = the granted token has at least one ``lane_we`` bit;
  ``word``, ``lane_we``, ``data`` (codewords) of the token. The VRF writes at the end of
  cycle a+1.
- ``o_wprog[c]``: ``valid`` for every granted token (also completion tokens), ``sb_id``,
  ``we`` = at least one lane written, ``word``, ``last``.
- ``o_res_credit[s]`` pulses for the source whose head was granted in cycle a.
- The retirement entry ``sb_id`` is updated at the end of cycle a+1: its fflags and vxsat take
  the OR of the token's; with ``last`` it is marked done and keeps the token's ``xres``.

Retirement and completion
-------------------------

- Retirement table: one entry per scoreboard entry. ``i_alloc`` with ``valid`` in cycle t
  writes entry ``sb_id``: allocated, not done, ``tag``, ``partial``, ``xres`` flag, fflags =
  0, vxsat = 0. The first token of that instruction can update it from cycle t+1.
- The writeback keeps a retire pointer (reset 0) equal to the scheduler's head. When the entry
  at the pointer is allocated and done, ``o_retire_valid`` is high with ``o_retire_sb`` = the
  pointer (combinational from registers), the entry is freed and the pointer advances at the
  end of that cycle. One instruction retires per cycle at most. ``i_sb_head`` must equal the
  pointer in every cycle (the scheduler frees its head on ``o_retire_valid``); an assertion
  checks it.
- The completion follows one cycle later: ``o_cpl_valid`` high in cycle r+1 for a retirement
  in cycle r, with ``tag``, ``partial``, ``fflags`` and ``vxsat`` (OR over all tokens of the
  instruction), ``xres_valid`` = the allocation's ``xres`` flag, ``xres`` = the last token's
  ``xres`` when ``xres_valid``, else zero.

Latency of a token pushed in cycle t, with no older head on its bank:

================= ==============================================
cycle             event
================= ==============================================
t                 ``i_res[s].valid``, pushed
t+1               queue head, channel granted, merge and encode
t+2               ``o_vrf_wr``, ``o_wprog``, ``o_res_credit[s]``
t+3               ``o_retire_valid`` if it was the last token of the head instruction
t+4               ``o_cpl_valid``
================= ==============================================

Corner cases
------------

- vl = 0 or vstart >= vl: the source sends one completion token (``lane_we`` = 0,
  ``last`` = 1); the instruction retires with the flags of that token.
- Partial instruction: the writeback writes what it is given (the producer does not write at
  or past element k); the completion reports ``partial`` from the allocation.
- Stores and other instructions without a VRF write complete through a completion token.
- Retirement is in order even when later instructions finish first; a done entry waits for
  every older one.
- Reset clears the queues, the write stage, the table and the pointer; nothing is flushed
  otherwise (instructions are never killed after issue).

Assertions
----------

No push into a full queue (per source); no pop of an empty queue; occupied queue entries
contiguous from the head; a written token's ``sb_id`` is allocated and not done;
an allocation targets a free entry; at most one write per bank (by construction: channel c is
bank c); ``i_sb_head`` equals the retire pointer; controls never unknown after reset.

``pip_wb``'s own checks, each one expression, are also the properties of its formal proof (the test
plan, "Formal": k-induction, depth 2, with the harness's invariants, both configurations). Per
source: the queue's head valid and full flags follow a token count kept in the assertion section
(pushes minus pops); tokens in the queue plus credits on their way back never exceed
``resq_depth(s)`` (the source's counter never goes below zero or above the depth); a head is taken
by at most one channel; the oldest head of each bank (ages computed again in the assertion section,
ties to the lower source) is taken; a watched token (the next one whenever none is watched; any one
in the proof) stays in its queue until it leaves and, in the next cycle, is written on its bank's
channel with its ``sb_id``, word, write enable and last flag, with its credit pulse. Per channel: at
most one grant, only to a head of its bank; the channel register holds a word of its bank. The
section is also compiled when ``FORMAL`` is defined, so that the proof can read the design as
synthesized.

Status
------

Run at Sensor-Hub and Edge-DSP on this RTL: Verilator ``-Wall`` and slang lint with the Verible
format check (``make lint``), ``make elab CONFIG=sensor_hub``, the unit bench ``dv/tests/wb`` (2
tests per configuration; it holds ``resq_depth(s)`` credits per source and sends flags and
``xres`` only where this specification lets a source set them), the ``dv/tests/vrf``,
``dv/tests/seq``, ``dv/tests/seq_cluster`` and ``dv/tests/perm`` benches and the top-level bench
``dv/tests/top_vpu`` (the random tests at Sensor-Hub, the benchmarks at Edge-DSP). The results
and the synthesis figures of ``make synth CONFIG=<config> SYN_TOP=pip_wb`` are in :doc:`syn`.
At Edge-DSP the ``top_vpu`` benchmarks keep their figures with these depths (``make test``,
bench ``top_vpu``): bench_vadd 1.00 EG per cycle, bench_vle R busy 100%, bench_chain 0.94 of the
port bound (its chain latency still unmeasured), bench_chain_vadd 0.94 and 2 cycles,
bench_vfmacc 8.0 FMAs per cycle, bench_sfma 8 cycles, bench_bank 3 conflict cycles per 384
micro-ops and 1.00 micro-ops per cycle. The Sensor-Hub ``top_vpu`` random tests (16) pass.
The LSU unit bench ``dv/tests/lsu`` at Sensor-Hub was run with the LSU's 4 credits: 50 of 51
tests pass; ``imixed`` fails (the bench sees an index read of a vsoxei16 before the bench took
its index values), and passes with 8 credits; the cause was not traced.
The body of every queue stays below the RAM wrapper's macro threshold at both configurations,
so the wrapper builds it from flops; its MBIST port is tied off (elaboration stops if a body
would need a macro).

Not built
---------

Nothing of this unit's function is missing.
