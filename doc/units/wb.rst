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

``pip_alloc_t`` needs the field ``partial`` (the instruction trapped at element k and executes
``[vstart, k)`` only) so that the completion can report it; the scheduler copies it from
``pip_iss_t.partial``.

Result queues and credits
-------------------------

- Each source s has a queue of ``pip_pkg::resq_depth(s)`` tokens: ``RESQ_DEPTH`` = 8 for
  ARITH0, ARITH1, PERM and the LSU, ``RESQ_DEPTH_A2`` = 10 for ARITH2. A credit comes back
  ``L + 5`` cycles after it is taken (functional-unit latency L; see :doc:`seq`, "Credits and
  completion"), so one token per cycle needs 7 entries behind the 2-cycle VALU, 8 behind the
  3-cycle multiplier and 10 behind the 5-cycle FMA. A token is pushed in every cycle where
  ``i_res[s].valid`` is high; there is no ready.
- Queue structure (``pip_wb_resq``): one register per entry; occupied entries are 0 .. n-1,
  oldest in entry 0, and shift down by one entry on a pop, so the head is a register and the
  allocation and merge of cycle a start from flops. A push goes to the lowest free entry (to
  the old tail's entry when the same cycle pops). The queues hold no memory array (the
  synthesis flow refuses memories over 4,096 bits; a queue holds up to 10 tokens of about 660
  bits at Edge-DSP).
- Credits: source s starts with ``resq_depth(s)`` credits (its own ``pip_credit_cnt``; the
  sequencers' ``RES_CREDITS`` default to it), spends one when it launches a micro-op that will
  produce a token, and gets one back for every pulse of ``o_res_credit[s]``. A push into a full
  queue is a design error (assertion); the token is then lost.
- A token pushed in cycle t is a queue head from cycle t+1. Only the head of a queue can be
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

Merge and encode (cycle a, registered to a+1)
---------------------------------------------

For every byte j of lane L of the granted head:

``new[L][j] = be_new[L][j] ? data[L][j] : (be_one[L][j] ? 8'hFF : old[L][j])``

and each lane word is encoded by ``pip_secded_enc`` (data in [63:0], check bits in [71:64]).
The producer computes the byte enables (see the architecture, "Writeback"); the writeback
applies them as given. Lanes whose ``lane_we`` is clear are not written (their codeword is
don't-care).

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

``pip_wb``'s own checks, each one expression, are also the properties of its formal proof (the
test plan, "Formal": bounded, depth 14, both configurations). Per source: the queue's head valid
and full flags follow a token count kept in the assertion section (pushes minus pops); tokens
in the queue plus credits on their way back never exceed ``resq_depth(s)`` (the source's counter
never goes below zero or above the depth); a head is taken by at most one channel; the oldest
head of each bank (ages computed again in the assertion section, ties to the lower source) is
taken; a watched token (the next one whenever none is watched; any one in the proof) stays in
its queue until it leaves and, in the next cycle, is written on its bank's channel with its
``sb_id``, word, write enable and last flag, with its credit pulse. Per channel: at most one
grant, only to a head of its bank; the channel register holds a word of its bank. The section
is also compiled when ``FORMAL`` is defined, so that the proof can read the design as
synthesized.

Status
------

Run at both configurations: Verilator ``-Wall`` and slang lint, Verible format, Yosys
elaboration of ``pip_top`` (``make elab``); the unit bench ``dv/tests/wb`` (4 tests, written
against ``RESQ_DEPTH`` credits for every source: the 10-entry ARITH2 queue is never filled by
it) and the top-level bench ``dv/tests/top_vpu``, which runs ARITH2 at its full depth. With the
per-entry queues Yosys infers no result-queue memory; the largest memory left in ``pip_wb`` is
the write stage's four codeword registers (4 x 288 bits at Edge-DSP), far below the flow's
limit.

Not built
---------

Nothing of this unit's function is missing.
