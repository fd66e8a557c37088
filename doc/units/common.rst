Common cells
============

This document specifies the common cells in ``rtl/common``. Every unit builds its queues,
arbiters, credit counters, RAMs, clock gates and ECC from these cells; none is duplicated
inside a unit. Unit tests of the cells are written from this document.

General conventions
-------------------

- Clock ``i_clk``, rising edge. Reset ``i_rst_n`` is synchronous and active low: while it is
  low at a rising edge, every control register takes its reset value at that edge.
  Datapath registers (FIFO storage, RAM arrays, data registers) have no reset and hold
  unknown values until written; no output that is qualified by a valid is defined while its
  valid is low.
- A *handshake* (transfer) happens in a cycle where valid and ready are both high at the
  rising edge. Valid never depends combinationally on ready of the same interface, except
  where stated.
- Parameters are ``int unsigned`` unless marked ``bit``. Illegal parameter values stop
  elaboration with ``$error`` and a message naming the cell and the parameter.
- Count widths: ``$clog2(X+1)`` bits for a value range ``0..X``; pointer and index widths
  ``$clog2(X)`` bits, at least 1.
- Concurrent assertions are disabled while ``i_rst_n`` is low. They are compiled unless
  ``SYNTHESIS`` is defined.
- Technology selection: the define ``PIP_ASAP7_CELLS`` selects the ASAP7 clock-gate cell and
  RAM macros (synthesis). Without it the behavioural clock gate and the project's macro
  models are used (simulation, lint, elaboration checks).

Cell list
---------

================== ==================================== ========================
cell               function                             latency
================== ==================================== ========================
pip_fifo           flop FIFO, any depth                 1 cycle (0 fall-through)
pip_skid           two-entry pipeline (skid) buffer     1 cycle
pip_credit_cnt     credit counter                       count updates next cycle
pip_arb_rr         round-robin arbiter                  combinational grant
pip_arb_age        oldest-first arbiter                 combinational grant
pip_ram_1r1w       synchronous RAM, one read one write  read data next cycle
pip_ram_1rw        synchronous RAM, one shared port     read data next cycle
pip_icg            integrated clock gate                --
pip_secded_enc     SECDED (72,64) encoder               combinational
pip_secded_dec     SECDED (72,64) decoder/corrector     combinational
pip_popcount       population count                     combinational
pip_lzc            leading/trailing zero count          combinational
================== ==================================== ========================

Support files (not instantiated by units): ``pip_secded_pkg`` (the SECDED parity-check
matrix; a file list names it before the other common cells), ``pip_ram_flop`` (the flop array
of both RAM wrappers), ``pip_ram_macro_1rw`` and
``pip_ram_macro_1r1w`` (macro selection and tiling, instantiated by the RAM wrappers),
``pip_fakeram_model`` and ``pip_fakeregfile_model`` (behavioural models of the ASAP7 macro
families).

pip_fifo
--------

First-in first-out queue built from flops.

Parameters

============= ======================== =================================================
name          default                  meaning
============= ======================== =================================================
DEPTH         2                        number of entries, >= 1, any value
WIDTH         8                        data width, >= 1 (used only to form the default T)
T             ``logic [WIDTH-1:0]``    entry type (``parameter type``)
FALL_THROUGH  0 (bit)                  0: registered output; 1: bypass when empty
CHECK_PUSH    0 (bit)                  1: ``i_push_valid`` while full is an error
CHECK_POP     0 (bit)                  1: ``i_pop_ready`` while no valid is an error
============= ======================== =================================================

``CHECK_PUSH`` and ``CHECK_POP`` are for queues whose producer or consumer is controlled by
credits and never looks at ready or valid: there a push into a full queue or a pop from an
empty one is a design error that the assertions must catch. With the defaults the ports
follow ordinary valid/ready rules (valid may be held high while not ready).

Ports (``CNT_W = $clog2(DEPTH+1)``)

================ ===== ========= ===================================================
port             dir   width     meaning
================ ===== ========= ===================================================
i_clk            in    1         clock
i_rst_n          in    1         synchronous reset, active low
i_flush          in    1         synchronous clear of all entries
i_push_valid     in    1         push side: entry offered
o_push_ready     out   1         push side: space available (``!o_full``)
i_push_data      in    T         push side: entry
o_pop_valid      out   1         pop side: entry available
i_pop_ready      in    1         pop side: consumer takes the entry
o_pop_data       out   T         pop side: oldest entry
o_count          out   CNT_W     number of stored entries, 0..DEPTH
o_full           out   1         ``o_count == DEPTH``
o_empty          out   1         ``o_count == 0``
================ ===== ========= ===================================================

Behaviour

- Push handshake: ``i_push_valid && o_push_ready``. Pop handshake:
  ``o_pop_valid && i_pop_ready``. Entries leave in the order they entered.
- ``o_push_ready = !o_full``. It depends only on registers: a full FIFO does not accept a
  push in the cycle it is popped (no path from ``i_pop_ready`` to ``o_push_ready``). Full
  throughput (one push and one pop every cycle) therefore needs ``DEPTH >= 2``; with
  ``DEPTH = 1`` and ``FALL_THROUGH = 0`` the FIFO passes one entry every two cycles.
- ``o_count``, ``o_full`` and ``o_empty`` are registered and count stored entries. In a
  cycle with a push handshake and a pop handshake of a stored entry the count is unchanged.
- ``FALL_THROUGH = 0``: ``o_pop_valid = !o_empty``; ``o_pop_data`` comes from the storage
  flops through the read multiplexer, with no combinational path from any push input. An
  entry pushed in cycle t is visible on the pop side from cycle t+1.
- ``FALL_THROUGH = 1``: as above, and in addition, while ``o_empty`` is high,
  ``o_pop_valid = i_push_valid`` and ``o_pop_data = i_push_data`` (same cycle). If that entry
  is popped in the same cycle it is not stored (``o_count`` stays 0); otherwise it is
  stored and shown again in the next cycle. In this cycle ``o_empty`` is high while
  ``o_pop_valid`` is high. This mode has a combinational path from the push inputs to the
  pop outputs.
- ``i_flush``: at the rising edge where it is high, the FIFO becomes empty (count 0, both
  pointers to entry 0). It does not gate any output in its own cycle: a pop handshake in the
  flush cycle delivers the shown entry, a push handshake in the flush cycle is discarded.
  ``i_rst_n`` low has the same effect as ``i_flush``.
- ``o_pop_data`` is undefined while ``o_pop_valid`` is low.

Assertions: no push handshake while full and no pop of a stored entry while empty
(internal overflow/underflow), ``o_count <= DEPTH``, ``o_full``/``o_empty`` consistent with
``o_count``, the write pointer ``o_count`` entries after the read pointer (modulo DEPTH),
``o_pop_valid`` exactly when an entry is stored or (fall-through) pushed; a watched entry (the
next stored one whenever none is watched; any one in the formal proof) stays stored with its
data until it leaves, and leaves after exactly the entries ahead of it with its data (order, no
loss, no duplication); with ``CHECK_PUSH``: ``!(i_push_valid && o_full)``; with ``CHECK_POP``:
``!(i_pop_ready && !o_pop_valid)``; controls are never X after reset (simulation only). Each is
one expression, proved by k-induction (the test plan, "Formal").

Elaboration checks: ``DEPTH >= 1``, ``WIDTH >= 1``.

pip_skid
--------

Two-entry pipeline buffer that cuts every combinational path between its two sides.

Parameters: ``WIDTH`` (default 8, >= 1), ``T`` (type, default ``logic [WIDTH-1:0]``).

============ ===== ===== ==============================================
port         dir   width meaning
============ ===== ===== ==============================================
i_clk        in    1     clock
i_rst_n      in    1     synchronous reset, active low
i_valid      in    1     input side: entry offered
o_ready      out   1     input side: buffer accepts (registered)
i_data       in    T     input side: entry
o_valid      out   1     output side: entry available (registered)
i_ready      in    1     output side: consumer takes the entry
o_data       out   T     output side: entry (registered)
============ ===== ===== ==============================================

Behaviour

- Storage: an output register and a skid register. ``o_valid``, ``o_data`` and ``o_ready``
  are flop outputs; ``o_ready`` is high exactly when the skid register is empty.
- Latency: an entry accepted at the edge of cycle t is on ``o_data`` in cycle t+1.
- Throughput: one entry per cycle while ``i_ready`` is high.
- When the output register holds an entry that is not taken (``o_valid && !i_ready``) and
  an input handshake happens, the input entry goes to the skid register and ``o_ready``
  goes low in the next cycle. When the output is taken or empty, it loads the skid entry if
  there is one, else the input entry of a handshake in this cycle.
- Order is preserved; no entry is lost or duplicated. After reset both registers are empty
  (``o_valid = 0``, ``o_ready = 1``).

Assertions: output valid stays high and data stable until taken; the skid register holds an
entry only behind an output entry; a watched entry (the next accepted one whenever none is
watched; any one in the formal proof) stays in the output or the skid register with its data
and leaves after exactly the entries ahead of it (order, no loss, no duplication); controls never
X after reset (simulation only). Each is one expression, proved by k-induction (the test plan,
"Formal").

pip_credit_cnt
--------------

Counts credits of a downstream resource. Resets full.

Parameters: ``CREDITS`` (default 4, >= 1): number of credits and reset value;
``GIVE_W`` (default 1, >= 1): width of the returned-credit count.

=========== ===== ================== ============================================
port        dir   width              meaning
=========== ===== ================== ============================================
i_clk       in    1                  clock
i_rst_n     in    1                  synchronous reset, active low (count = CREDITS)
i_take      in    1                  consume one credit this cycle
i_give      in    GIVE_W             number of credits returned this cycle
o_avail     out   1                  at least one credit (registered)
o_count     out   $clog2(CREDITS+1)  credits available (registered)
=========== ===== ================== ============================================

Behaviour

- ``o_count`` next = ``o_count - i_take + i_give``. ``o_avail = (o_count != 0)``, held in
  its own flop (computed from the next count).
- A take is legal only while ``o_avail`` is high; a credit given in the same cycle does not
  make a take legal (no combinational path from ``i_give``). Take and give in the same
  cycle are allowed.
- Underflow (``i_take`` while ``o_count == 0``) and overflow (next count > ``CREDITS``) are
  design errors caught by assertions; the count after such an error is unspecified.

Assertions: no underflow, no overflow, ``o_count <= CREDITS``, ``o_avail == (o_count != 0)``,
conservation (``o_count`` plus the credits taken and not returned, counted separately, equals
``CREDITS``), inputs never X after reset (simulation only). Each is one expression, proved by
k-induction (the test plan, "Formal").

pip_arb_rr
----------

Round-robin arbiter among N requesters with a one-hot grant.

Parameters: ``N`` (default 4, >= 1); ``ADVANCE_ON_ACCEPT`` (bit, default 0).

=============== ===== ============ ==============================================
port            dir   width        meaning
=============== ===== ============ ==============================================
i_clk           in    1            clock
i_rst_n         in    1            synchronous reset, active low (pointer = 0)
i_req           in    N            request per requester
i_accept        in    1            grant consumed (used when ADVANCE_ON_ACCEPT = 1)
o_grant         out   N            one-hot grant, or zero when no request
o_grant_idx     out   $clog2(N)>=1 index of the granted requester (0 when none)
o_valid         out   1            some requester is granted (``|i_req``)
=============== ===== ============ ==============================================

Behaviour

- A pointer P (reset 0) gives the priority order P, P+1, ..., N-1, 0, ..., P-1. The grant
  goes to the first requester in that order. The grant is combinational from ``i_req`` and
  the pointer register.
- Advancing cycle: with ``ADVANCE_ON_ACCEPT = 0`` every cycle with a grant; with
  ``ADVANCE_ON_ACCEPT = 1`` every cycle with a grant and ``i_accept`` high. After an
  advancing grant to index g, P becomes g+1, or 0 when g = N-1. Otherwise P holds.
- With ``ADVANCE_ON_ACCEPT = 1`` the grant is not locked: if requests change before
  ``i_accept``, the grant follows them from the same pointer.
- Fairness: a requester that keeps requesting is granted within N advancing cycles.

Assertions: ``o_grant`` is one-hot or zero, zero exactly when ``i_req`` is zero, and a
subset of ``i_req``; ``o_grant_idx`` matches ``o_grant``; the mask is a pointer (ones from P
up); after an advancing grant to g the pointer is g+1 (0 after N-1); no requester before the
granted one in the order P, P+1, ..., P-1 requests; a requester that keeps requesting loses at
most N-1 advancing cycles (with the remaining distance to the pointer, the bound is inductive).
Each is one expression, proved by k-induction (the test plan, "Formal").

pip_arb_age
-----------

Grants the oldest requester. Ages are ranks given by the user (the VRF bank arbiter and the
write channels pass the position relative to the scoreboard head).

Parameters: ``N`` (default 4, >= 1), ``AGE_W`` (default 3, >= 1).

============ ===== ================== ==============================================
port         dir   width              meaning
============ ===== ================== ==============================================
i_clk        in    1                  clock (assertions only)
i_rst_n      in    1                  reset (assertions only)
i_req        in    N                  request per requester
i_age        in    [N-1:0][AGE_W-1:0] age rank of requester i in ``i_age[i]``,
                                      smaller is older
o_grant      out   N                  one-hot grant, or zero when no request
o_grant_idx  out   $clog2(N)>=1       index of the granted requester (0 when none)
o_valid      out   1                  ``|i_req``
============ ===== ================== ==============================================

Behaviour

- Requester i wins when it requests and, for every other requester j that requests,
  ``i_age[i] < i_age[j]``, or ``i_age[i] == i_age[j]`` and ``i < j`` (ties go to the lower
  index). Exactly one requester wins when any requests.
- Structure: an N x N compare matrix (``older[i][j]``; only i < j is compared, the lower
  triangle is its complement) followed by an AND reduction per row. No serial chain: depth
  is one AGE_W-bit compare plus a log2(N) AND tree, so the matrix can be registered by a
  user that pipelines the grant.
- No state: purely combinational.

Assertions: ``o_grant`` one-hot or zero, zero exactly when ``i_req`` is zero, subset of
``i_req``; ``o_grant_idx`` matches ``o_grant``; no requester that is older than the granted one,
or as old with a lower index, requests. Each is one expression, proved for N = 5 and 8 (the test
plan, "Formal").

RAM wrappers: pip_ram_1r1w and pip_ram_1rw
------------------------------------------

Synchronous RAMs behind a technology wrapper. Read data is registered: the word addressed in
cycle t is on ``o_rdata`` in cycle t+1 and held until the next read.

Parameters: ``WORDS`` (default 16, >= 2), ``WIDTH`` (default 72, >= 1).
``ADDR_W = $clog2(WORDS)``.

Ports of pip_ram_1r1w

============== ===== ======= ================================================
port           dir   width   meaning
============== ===== ======= ================================================
i_clk          in    1       clock
i_rst_n        in    1       reset (assertions only; the array has no reset)
i_re           in    1       read enable
i_raddr        in    ADDR_W  read address
o_rdata        out   WIDTH   read data, one cycle after ``i_re``
i_we           in    1       write enable
i_waddr        in    ADDR_W  write address
i_wdata        in    WIDTH   write data
i_scan_en      in    1       scan shift: RAM neither read nor written
i_mbist_en     in    1       MBIST owns the RAM
i_mbist_we     in    1       MBIST write (1) or read (0)
i_mbist_addr   in    ADDR_W  MBIST address
i_mbist_wdata  in    WIDTH   MBIST write data
o_mbist_rdata  out   WIDTH   MBIST read data (same register as ``o_rdata``)
============== ===== ======= ================================================

pip_ram_1rw has the same ports except that the functional port is ``i_req`` (access),
``i_we`` (1 write, 0 read), ``i_addr``, ``i_wdata``, ``o_rdata``.

Behaviour (both)

- Port owner, highest priority first: ``i_scan_en`` high: no read, no write, ``o_rdata``
  holds (protects contents during scan shift). Else ``i_mbist_en`` high: each cycle one
  MBIST access at ``i_mbist_addr``, a write when ``i_mbist_we`` is high, else a read;
  functional enables are ignored. Else the functional port.
- ``o_rdata`` and ``o_mbist_rdata`` are the same signal. It changes only in the cycle after a
  read (pip_ram_1rw: after any access, since every access reads); otherwise it holds.
- Read during write (pip_ram_1r1w, same address in the same cycle): the read returns the old
  data; the new data is visible to reads from the next cycle. pip_ram_1rw write cycle: the
  access also reads, ``o_rdata`` in the next cycle is the old data of that address
  (read-first), as a write through the MBIST port does.
- Addresses at or above ``WORDS`` are errors (assertion). Such a write changes no word below
  ``WORDS``; such a read returns undefined data.
- Implementation: pip_ram_1r1w follows the flop/macro rule below ("Flop or macro"): the flop
  array ``pip_ram_flop`` (below) or ASAP7 register-file macros. pip_ram_1rw uses the flop
  array up to ``WORDS * WIDTH <= 4096`` bits and the one-port macros above. Every
  implementation gives the same cycle behaviour.
- MBIST word (pip_ram_1r1w): parameter ``MBIST_W`` (default ``WIDTH``, 1 .. ``WIDTH``) sets the
  width of ``i_mbist_wdata`` and ``o_mbist_rdata``; ``SLICES = ceil(WIDTH / MBIST_W)``. The
  MBIST address is ``ADDR_W + $clog2(SLICES)`` bits (``ADDR_W`` alone for one slice): the low
  ``ADDR_W`` bits are the row, the bits above it a slice index. An MBIST write stores
  ``i_mbist_wdata`` repeated over the word (slice 0 in the low bits, the last slice truncated);
  an MBIST read returns, from the next cycle, bits ``[k*MBIST_W +: MBIST_W]`` of ``o_rdata``
  (zero above ``WIDTH``) where k is the slice index of the last MBIST read (a reset value of
  0). A unit whose word is wider than the top-level MBIST port uses this to test every bit
  through the narrower port.

Flop array (``pip_ram_flop``). Parameters ``WORDS`` (>= 2) and ``WIDTH`` (>= 1); ports
``i_clk``, write port ``i_we``, ``i_waddr``, ``i_wdata``, read port ``i_re``, ``i_raddr``,
``o_rdata``. ``WORDS`` words with a per-word write enable and no reset; a write at or above
``WORDS`` changes no word. The read data register has an enable and no reset: the word at
``i_raddr`` in a cycle with ``i_re`` is on ``o_rdata`` in the next cycle and held; a read of the
word written in the same cycle returns the old word. pip_ram_1r1w connects its two ports after
port ownership; pip_ram_1rw connects its one address to both ports, with read enable = access
and write enable = write access, which gives its read-first write cycle. The wrappers keep the
port ownership and the assertions; the flop array checks its parameters and has no assertions
of its own.

Macro mapping. The ASAP7 platform of the OpenROAD flow provides these macros (none has a
simulation model in the kit; the project's models are ``pip_fakeram_model`` and
``pip_fakeregfile_model``):

- one-port (``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in``, ``rd_out``):
  fakeram7_64x21, fakeram7_64x25, fakeram7_64x28, fakeram7_64x256, fakeram7_128x64,
  fakeram7_256x32, fakeram7_256x34, fakeram7_256x256, fakeram7_2048x39, fakeram_32x46,
  fakeram_64x20, fakeram_64x22, fakeram_256x64, fakeram_256x128, fakeram_512x8;
- one read, one write (``rclk``, ``wclk``, ``ren_in``, ``wen_in``, ``raddr_in``,
  ``waddr_in``, ``wdata_in``, ``wmask_in`` (per bit), ``rdata_out``): fakeregfile_32x46,
  fakeregfile_64x64, fakeregfile_128x64.

pip_ram_1rw uses the one-port family, pip_ram_1r1w the 1R1W family. Selection: among the
macros of the family with depth >= ``WORDS``, with ``ceil(WIDTH / macro width)`` copies placed
side by side, pip_ram_1rw takes the one that needs the fewest bits in total and pip_ram_1r1w
the one whose copies take the least footprint (section "Flop or macro"), first in the order
listed above on a tie. Unused high address bits are tied to zero, unused data bits to zero,
``wmask_in`` to all ones, both clocks of a register file to ``i_clk``. If no macro of the
family is deep enough, elaboration stops with an ``$error`` that names the cell, ``WORDS``
and ``WIDTH``. The macros' read-during-write behaviour is not specified by the kit; the
wrappers assume old data (the models implement it).

File lists: ``PIP_ASAP7_CELLS`` defined (synthesis): the macro is instantiated by name and
the flow reads its LEF and Liberty files (``ADDITIONAL_LEFS``/``ADDITIONAL_LIBS``). Not
defined: the same generate branch instantiates the project's model of the chosen macro with
the macro's geometry, so ``rtl/common/pip_fakeram_model.sv`` and
``rtl/common/pip_fakeregfile_model.sv`` must be in every simulation, lint and elaboration
file list; a synthesis list may omit them.

Assertions: addresses in range when used, enables never X after reset.

Flop or macro
~~~~~~~~~~~~~

pip_ram_1r1w builds ``WORDS x WIDTH`` from macros when the macro set takes no more area than
the flop array would, and always above the flow's 4,096-bit flop limit; the functions of
``pip_ram_pkg`` (``ram_macro_select``, ``ram_use_macro``) hold the rule, and units that must
know how a body is built call them. The figures behind it:

- Flop array: one stored bit costs 5.4 cells and 0.77 um^2 (flop, write-enable select, its
  share of the read multiplexer and of the read data register). Measured by ``make synth
  CONFIG=sensor_hub`` (hierarchical, the whole-chip run of the area figure) on the read data
  buffer's 16 x 128 flop array: 11,092 cells, 2,176 flops, 1,572 um^2 for 2,048 bits.
- Macro: one cell per copy, plus the tie cells of unused address and data bits. Its footprint
  is the LEF size plus the flow's 2 um placement halo (``MACRO_PLACE_HALO = 2 2``) on every
  side, where no standard cell may sit:

  ================== =============== ========== ============== ================= ==========
  macro              LEF size (um)   Liberty    footprint with bits that pay     minimum
                                     area       halo (um^2)    for one copy      fill
  ================== =============== ========== ============== ================= ==========
  fakeregfile_32x46  6.08 x 16.80    82.4       209.7          273 of 1,472      18.5 %
  fakeregfile_64x64  8.36 x 28.00    229.3      395.5          514 of 4,096      12.5 %
  fakeregfile_128x64 8.36 x 33.60    275.2      464.7          604 of 8,192      7.4 %
  ================== =============== ========== ============== ================= ==========

- In cells a macro pays for any array above a few bits (one cell against 5.4 per bit), so the
  area decides. The threshold: ``WORDS * WIDTH * 0.77 um^2 >= copies * footprint``, copies =
  ``ceil(WIDTH / macro width)`` of the macro whose copies take the least footprint among those
  at least ``WORDS`` deep (first in table order on a tie). Per copy that is the "bits that pay"
  column, and as a share of the copies' capacity the "minimum fill". No macro deep enough
  (``WORDS > 128``): flops up to 4,096 bits, else elaboration stops in
  ``pip_ram_macro_1r1w``.
- Timing (the macros' Liberty files, one corner, read at both the slow and the fast corner):
  clock to ``rdata_out`` 218 ps at every load and slew of the tables; setup and hold of every
  input 50 ps; minimum period 157 ps (the file's one corner is typical; the flow applies it
  at the slow corner too). A flop array's read data comes from its read register (70 to
  110 ps clock to output at the slow corner: DFFHQNx1 of the SS sequential library at loads
  of 1 to 6 fF), so a macro hands its reader about 110 to 150 ps less of the cycle; its
  inputs need 50 ps setup instead of the flop array's write-decode and
  read-multiplexer paths, and a hold of 50 ps that the layout's hold repair covers. Every
  reader below registers the read data after at most one stage of logic: the VRF decodes and
  corrects (SECDED) in the stage after the RAM read and registers the word, the result queue
  heads feed the writeback's allocation stage (+934 ps register to register before, see the
  writeback specification), the read data buffer feeds the load aligner's first register.
- Read data hold: the wrapper's read data holds while no read is made. The project's model
  holds it; the kit's behavioural Verilog of the macros drives ``rdata_out`` unknown while
  ``ren_in`` is low; besides, its fakeregfile_32x46 does not parse (Verilator 5.052: syntax
  error at its read process) and ORs the write data into the word, ignoring ``wmask_in``, and
  its fakeregfile_64x64 and fakeregfile_128x64 have the one-port pins of the fakeram family,
  not the 1R1W pins of their LEF and Liberty files. A netlist simulation therefore uses the
  project's model for the macros.
- Netlist simulation: a synthesized or routed netlist instantiates the macros by name, where
  the RTL instantiates ``pip_fakeregfile_model`` with the macro's geometry. The simulation
  models ``dv/macros/fakeregfile_32x46.sv``, ``fakeregfile_64x64.sv`` and
  ``fakeregfile_128x64.sv`` (file list ``dv/macros/macros.f``) are modules of the macros'
  names and pins, each one instance of ``pip_fakeregfile_model`` with its macro's depth and
  width, so the netlist's RAMs behave exactly as the RTL's. Only the netlist smoke build reads
  them (:doc:`../test-plan`, "Netlist smoke test"); a synthesis, lint or RTL simulation file
  list never does, since there the names are the kit's macros. No RAM of either configuration
  is built from the one-port fakeram macros (``pip_ram_1rw`` has no instance), so they have no
  netlist model.

Where the rule puts the RAMs (elaborated at both configurations):

======================================= ============= ========== ==========================
RAM (instance)                          Sensor-Hub    Edge-DSP   built from
======================================= ============= ========== ==========================
VRF bank (``pip_vrf_slice``), per bank  8 x 72        16 x 72    macros: 2 x 32x46
                                        (19.6 %)      (39 %)     (both)
LSU read data buffer (``pip_lsu_rdb``)  128 x 128     2 banks of SH 2 x 128x64 (100 %), ED
                                                      128 x 256  2 x 4 x 128x64 (100 %)
result queue body ARITH0                6 x 140       6 x 271    flops (14 %, 18.4 %)
result queue body ARITH1                7 x 145       7 x 276    SH flops (17 %), ED 6 x
                                                                 32x46 (22 %)
result queue body ARITH2                9 x 144       9 x 275    macros: SH 4, ED 6 x 32x46
result queue body PERM                  11 x 144      11 x 275   macros: SH 4, ED 6 x 32x46
result queue body LSU                   3 x 139       3 x 270    flops (7 %, 9 %)
sequencer metadata queue bodies         2..5 x 196    2..5 x 360 flops (at most 5 %, 15 %)
======================================= ============= ========== ==========================

Macros per configuration: Sensor-Hub 16 (VRF) + 8 (result queues) = 24 fakeregfile_32x46 and
2 fakeregfile_128x64 (read data buffer); Edge-DSP 32 (VRF) + 18 (result queues) = 50
fakeregfile_32x46 and 8 fakeregfile_128x64 (read data buffer). No RAM of either configuration
maps to fakeregfile_64x64. ``syn/<config>/config.mk`` lists the macro types in ``PIP_MACROS``
(fakeregfile_32x46 and fakeregfile_128x64 at both; the flow's ``ADDITIONAL_LEFS`` and
``ADDITIONAL_LIBS``), and ``make elab`` fails when the types the synthesis view instantiates
differ from that list.

Queue bodies kept in ``pip_fifo`` flops, checked against the rule. In the wrapper such a queue
would keep a one-word flop head (its readers take the head in its arrival cycle or through
logic the macro's 218 ps would lengthen), so the body is ``DEPTH - 1`` words:

=================================== ===================== ====================== ==========
queue (entries x bits)              Sensor-Hub body       Edge-DSP body          result
                                    (bits that pay)       (bits that pay)
=================================== ===================== ====================== ==========
sequencer operand data, 6 x DLEN    5 x 128 = 640 (819)   5 x 256 = 1,280        flops
                                                          (1,638)
sequencer micro-op queue, 7 entries 6 x 153 = 918 (1,092) 6 x 175 = 1,050        flops
                                                          (1,092)
permute FP reduction buffer, 6      5 x 133 = 665 (819)   5 x 265 = 1,325        flops
                                                          (1,638)
permute old-destination queue, 4    3 x 128 = 384 (819)   3 x 256 = 768 (1,638)  flops
permute read queue, 2               1 word                1 word                 flops
=================================== ===================== ====================== ==========

None of them pays at these sizes; a body that grows past its "bits that pay" moves to the
wrapper with its MBIST route.

pip_icg
-------

Integrated clock gate: ``o_clk`` follows ``i_clk`` while enabled, else stays low.

============ ===== ===== ===================================================
port         dir   width meaning
============ ===== ===== ===================================================
i_clk        in    1     clock
i_en         in    1     functional enable, sampled while ``i_clk`` is low
i_test_en    in    1     test enable (scan): forces the clock on
o_clk        out   1     gated clock
============ ===== ===== ===================================================

- Behavioural form (no ``PIP_ASAP7_CELLS``): a latch, transparent while ``i_clk`` is low,
  holds ``i_en | i_test_en``; ``o_clk = i_clk & latch``. An enable that changes in cycle t
  (after the rising edge) gates the rising edge that ends cycle t: registers clocked by
  ``o_clk`` see the change at the next edge. No glitches: the latch is closed while
  ``i_clk`` is high.
- ``PIP_ASAP7_CELLS`` defined: the cell ``ICGx1_ASAP7_75t_R`` (``CLK``, ``ENA``, ``SE``,
  ``GCLK``; Liberty ``latch_posedge_precontrol``) is instantiated with ``ENA = i_en``,
  ``SE = i_test_en``. The platform lists ``ICG*`` as don't-use, which keeps the resizer from
  inserting or swapping it; an instantiated cell stays.
- No reset. This is the only intended latch in the design. ``read_slang`` flattens the
  hierarchy, so the elaboration check excludes it by source file, after ``proc``::

    select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr %u %u %u a:src=*pip_icg.sv* %d


SECDED (72,64): pip_secded_enc and pip_secded_dec
-------------------------------------------------

The matrix is defined once, in ``pip_secded_pkg`` (``SECDED_H``), and evaluated at elaboration.
Hsiao code: every column of the parity-check matrix H has odd weight, so a single error gives
an odd-weight syndrome and a double error a non-zero even-weight syndrome.

Codeword layout: ``code[63:0]`` = data ``d[63:0]``, ``code[71:64]`` = check bits ``c[7:0]``.

Column of data bit i, ``h[i]`` (8 bits, bit r is row r):

- i = 0..55: the 56 8-bit values of weight 3 in increasing numeric order
  (``h[0] = 8'h07``, ``h[1] = 8'h0B``, ``h[2] = 8'h0D``, ``h[3] = 8'h0E``, ``h[4] = 8'h13``,
  ..., ``h[55] = 8'hE0``);
- i = 56..63: the weight-5 value ``8'h1F`` rotated left by i-56 positions:
  ``8'h1F, 8'h3E, 8'h7C, 8'hF8, 8'hF1, 8'hE3, 8'hC7, 8'h8F``.

Check bit r has column ``1 << r``. Every row of H then holds 26 data bits and one check bit.

- Encoder: ``c[r] = XOR of d[i] over all i with h[i][r] = 1``. Zero data encodes to an
  all-zero codeword.
- Decoder: syndrome ``s[r] = code[64+r] XOR (XOR of code[i] over i with h[i][r] = 1)``.

  - ``s == 0``: no error; ``o_single = 0``, ``o_double = 0``.
  - ``s == h[i]`` for a data bit i: data bit i is flipped in ``o_data``; ``o_single = 1``.
  - ``s`` has weight 1: a check bit is in error, ``o_data`` = received data;
    ``o_single = 1``.
  - any other non-zero ``s`` (even weight, or an odd weight that is no column):
    ``o_double = 1``, ``o_single = 0``, ``o_data`` = received data uncorrected.

Ports. Encoder: ``i_data[63:0]``, ``o_code[71:0]``. Decoder: ``i_code[71:0]``,
``o_data[63:0]`` (corrected), ``o_syndrome[7:0]``, ``o_single``, ``o_double``. Both are
combinational without clock; the VRF places registers around them. Depth: a 27-input XOR
per check bit, then an 8-bit compare per data bit.

pip_popcount
------------

Parameters: ``WIDTH`` (default 64, >= 1). Ports: ``i_data[WIDTH-1:0]``,
``o_count[$clog2(WIDTH+1)-1:0]`` = number of one bits. Combinational: the input is padded
with zeros to a power of two and summed by a balanced binary adder tree; level l adds pairs of
l-bit counts into (l+1)-bit counts.

pip_lzc
-------

Parameters: ``WIDTH`` (default 64, >= 1); ``TRAILING`` (bit, default 0).
``CNT_W = $clog2(WIDTH)``, at least 1.

Ports: ``i_data[WIDTH-1:0]``, ``o_count[CNT_W-1:0]``, ``o_zero``.

- ``TRAILING = 0``: ``o_count`` = number of zero bits above the most significant one
  (``i_data[WIDTH-1]`` set gives 0).
- ``TRAILING = 1``: ``o_count`` = number of zero bits below the least significant one
  (``i_data[0]`` set gives 0).
- ``i_data == 0``: ``o_zero = 1`` and ``o_count = 0``. Otherwise ``o_zero = 0``.
- Combinational, a binary tree of log2 levels over the input padded to a power of two; each
  node takes the upper half's count, or the lower half's with the upper half's zeros added as
  the top bit.

Structure of pip_lzc, pip_popcount and pip_fma_csa
--------------------------------------------------

These three cells are trees written with generate loops. Each tree level has its own node
vector, declared inside that level's generate block and sized to that level, and reads the
level below by name (``gen_level[l-1]``). They once kept every level in one array indexed by
level: to Verilator each such array is one variable whose bits feed other bits of itself, a
combinational cycle that its data-flow optimizer (the ``dfg-breakCycles`` stage) had to break
bit by bit. Verilating one ``pip_lzc`` at ``WIDTH = 512`` (the LSU front end's mask count at
Edge-DSP) took 482 s with the one array and 4.9 s with the per-level vectors, one
``pip_popcount`` at ``WIDTH = 512`` 758 s and 2.2 s (``verilator --cc -O3 -Wall`` of the cell
alone, on a shared machine at a load of about 25 on 8 cores). The function is unchanged:
``make eqy`` proves the cells equivalent to their one-array versions at the parameter sets the
design uses (the test plan, "Formal"), and so is the logic: Yosys ``synth -flatten`` with
``abc`` to simple gates gives 1,717 and 1,716 cells at 23 levels for ``pip_lzc`` (512,
trailing), 17,406 and 17,398 cells at 17 levels for ``pip_fma_csa`` (108 bits, 28 rows to 4)
and 316 cells at 27 levels for ``pip_popcount`` (64), one-array and per-level versions.
``flock /tmp/pip-synth.lock make synth CONFIG=sensor_hub SYN_TOP=pip_fma BUILD=build-syn``
(both carry-save trees and the normalization count) with the per-level cells: 33,559 cells,
1,893 flip-flops; slow corner worst setup slack +127 ps (input to register), +812 ps register
to register, +915 ps register to output; fast corner hold -2 ps before repair. The figures of
the one-array cells in :doc:`fma` ("Status", earlier FMA RTL) are 33,756 cells, +53 ps, +781 ps
and +915 ps: no path is worse.

Effect on the Edge-DSP top-level bench (``top_vpu``, the runner's Verilator options, on the
same shared machine at a load of about 25 on 8 cores): ``python3 dv/run_tests.py --bench
top_vpu --config edge_dsp --test '*/directed' -j 2`` printed ``verilate 269.6 s`` (250.0 s CPU)
with the one-array cells and ``verilate 151.6 s`` (76.2 s CPU) with the per-level ones; the
directed test passed with both. A ``--stats`` run after the change: 85 s CPU, no stage above
57 s wall (the largest is the C++ output), ``dfg-breakCycles`` no longer among the large ones.
The wall figure is above two minutes on this shared machine; no idle-machine figure was taken.
Other Edge-DSP benches after the change, Verilator run alone: ``seq_cluster`` 32 s CPU (82 s
wall), ``perm`` 24 s (64 s), ``lsu`` 11 s (29 s); Sensor-Hub ``top_vpu`` 44 s (93 s).
