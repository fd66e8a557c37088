Pipit-VPU integration guide
===========================

This document is for the SoC integrator: the top-level ports of ``pip_top`` grouped by interface,
clock and reset, configurations and their file lists, the AXI4 attributes the memory port uses,
DFT ports, and the system-level rules. The host handshakes are specified in
:doc:`host-interface`.

Configurations and file lists
-----------------------------

===================== ======================= ==============================================
configuration         file list               notes
===================== ======================= ==============================================
Edge-DSP (main)       ``rtl/edge_dsp.f``      VLEN 512, 4 lanes, 256-bit AXI4, 24 read bursts
Sensor-Hub (smallest) ``rtl/sensor_hub.f``    VLEN 128, 2 lanes, 128-bit AXI4, 8 read bursts
===================== ======================= ==============================================

Each file list compiles that configuration's ``pip_cfg_pkg`` and then ``rtl/core.f``; paths are
relative to the repository root. The top module is ``pip_top``; it has no parameters (every
value comes from the configuration package). ``pip_cfg_check`` stops elaboration with an error
on an illegal configuration.

Clock and reset
---------------

One clock, ``i_clk``, 500 MHz, shared with the host; every flop of the block is in this domain and
there is no clock-domain crossing inside the block. Each lane (``pip_lane``: its VRF slice, VALU
lane and shared-cluster lane) runs on a copy of ``i_clk`` through its own clock-gate cell
(``pip_icg``, the ASAP7 integrated clock gate with ``PIP_ASAP7_CELLS``), in the same domain: clock
tree synthesis balances the gated copies with ``i_clk`` like any other clock-tree branch, and the
paths between a lane and the rest of the block are timed as ordinary synchronous paths. A
lane's gate closes on its own, without quiesce or software action, while nothing in the block
needs its lane and the lane's ``LANE_CG.EN`` bit is set, and opens on the next dispatch offered
(see "Control block"). ``i_rst_n`` is a synchronous active-low reset:
the integrator synchronises its deassertion to ``i_clk`` (with the SoC's reset synchroniser) and
holds it for at least two cycles. After reset the VRF init sequence writes every word
(``BANK_ROWS`` cycles: 16 at Edge-DSP, 8 at Sensor-Hub) and ``o_disp_ready`` stays low until it
ends.
``i_rst_n`` resets the whole VPU but nothing beyond its ports: an R beat, a W burst or a B
response still outstanding at a reset would be taken by the reset VPU for its new transactions,
whose read-table entries, and so ARIDs, are reused at once. Reset the memory port's interconnect
or slave in the same cycles (``i_rst_n`` is the port's ARESETn), or reset the VPU alone only
while ``o_mem_idle`` is high.

Ports
-----

Widths: ``VL_W`` = log2(VLEN) + 1 (10 at Edge-DSP, 8 at Sensor-Hub); ``TAG_W`` = log2(IB
entries) + 1 (5 and 4); ``AXI_ID_W`` = 5 and 3; ``AXI_DATA_W`` = 256 and 128; ``PADDR_W`` = 56.

Host dispatch, resolution, commit, flush, completion (see :doc:`host-interface`)
  ``i_disp_valid``, ``o_disp_ready``, ``o_disp_tag[TAG_W-1:0]``, ``i_disp_insn[31:0]``,
  ``i_disp_pc[63:0]``, ``i_disp_opa[63:0]``, ``i_disp_opb[63:0]``, ``i_disp_vill``,
  ``i_disp_vma``, ``i_disp_vta``, ``i_disp_vsew[2:0]``, ``i_disp_vlmul[2:0]``,
  ``i_disp_vl[VL_W-1:0]``, ``i_disp_vstart[VL_W-1:0]``, ``i_disp_frm[2:0]``,
  ``i_disp_vxrm[1:0]``, ``i_disp_priv[1:0]``;
  ``o_resol_valid``, ``o_resol_tag``, ``o_resol_kind[1:0]``, ``o_resol_cause[4:0]``,
  ``o_resol_tval[63:0]``, ``o_resol_elem[VL_W-1:0]``;
  ``i_commit_valid``; ``i_flush_valid``, ``i_flush_tag``;
  ``o_cpl_valid``, ``o_cpl_tag``, ``o_cpl_partial``, ``o_cpl_fflags[4:0]``, ``o_cpl_vxsat``,
  ``o_cpl_xres_valid``, ``o_cpl_xres[63:0]``.

Scalar arithmetic port
  ``i_sreq_valid``, ``o_sreq_ready``, ``i_sreq_id[3:0]``, ``i_sreq_op[5:0]``, ``i_sreq_fmt_d``,
  ``i_sreq_int_fmt[1:0]``, ``i_sreq_word``, ``i_sreq_rm[2:0]``, ``i_sreq_a[63:0]``,
  ``i_sreq_b[63:0]``, ``i_sreq_c[63:0]``; ``o_srsp_valid``, ``o_srsp_id[3:0]``,
  ``o_srsp_result[63:0]``, ``o_srsp_fflags[4:0]``.

Scalar memory ordering handshake
  ``i_ord_valid``, ``i_ord_store``, ``i_ord_tag[TAG_W-1:0]``, ``o_ord_ready``.

Translation port (to the host MMU)
  ``o_xreq_valid``, ``i_xreq_ready``, ``o_xreq_vpn[51:0]``, ``o_xreq_store``,
  ``o_xreq_priv[1:0]``; ``i_xrsp_valid``, ``i_xrsp_ppn[PADDR_W-13:0]``, ``i_xrsp_page_fault``,
  ``i_xrsp_access_fault``, ``i_xrsp_idempotent``, ``i_xrsp_cacheable``; ``o_mem_idle``.

AXI4 master (memory port)
  Write address ``o_axi_awvalid``, ``i_axi_awready``, ``o_axi_awid``, ``o_axi_awaddr``,
  ``o_axi_awlen[7:0]``, ``o_axi_awsize[2:0]``, ``o_axi_awburst[1:0]``, ``o_axi_awlock``,
  ``o_axi_awcache[3:0]``, ``o_axi_awprot[2:0]``, ``o_axi_awqos[3:0]``; write data
  ``o_axi_wvalid``, ``i_axi_wready``, ``o_axi_wdata``, ``o_axi_wstrb``, ``o_axi_wlast``; write
  response ``i_axi_bvalid``, ``o_axi_bready``, ``i_axi_bid``, ``i_axi_bresp[1:0]``; read address
  ``o_axi_arvalid``, ``i_axi_arready``, ``o_axi_arid``, ``o_axi_araddr``, ``o_axi_arlen[7:0]``,
  ``o_axi_arsize[2:0]``, ``o_axi_arburst[1:0]``, ``o_axi_arlock``, ``o_axi_arcache[3:0]``,
  ``o_axi_arprot[2:0]``, ``o_axi_arqos[3:0]``; read data ``i_axi_rvalid``, ``o_axi_rready``,
  ``i_axi_rid``, ``i_axi_rdata``, ``i_axi_rresp[1:0]``, ``i_axi_rlast``.

APB4 slave (control block)
  ``i_apb_psel``, ``i_apb_penable``, ``i_apb_pwrite``, ``i_apb_paddr[11:0]``,
  ``i_apb_pwdata[31:0]``, ``i_apb_pstrb[3:0]``, ``i_apb_pprot[2:0]``; ``o_apb_pready``,
  ``o_apb_prdata[31:0]``, ``o_apb_pslverr``.

Interrupt, quiesce
  ``o_irq`` (level); ``i_quiesce_req``, ``o_quiesce_ack``.

DFT
  ``i_scan_en`` (scan shift: RAM wrappers hold their contents, every lane clock gate open);
  MBIST: ``i_mbist_en``, ``i_mbist_sel[7:0]`` (RAM select: lane * 4 + bank for the VRF banks,
  NLANES * 4 for the LSU read data buffer, NLANES * 4 + 1 + s for the body of writeback result
  queue s, s = 0 ARITH0, 1 ARITH1, 2 ARITH2, 3 PERM, 4 LSU), ``i_mbist_we``,
  ``i_mbist_addr[7:0]``, ``i_mbist_wdata[MBIST_W-1:0]``, ``o_mbist_rdata[MBIST_W-1:0]`` (read
  data one cycle after the address; ``MBIST_W`` = max(72, AXI data width): 256 at Edge-DSP, 128
  at Sensor-Hub; the VRF banks use bits [71:0]). A result queue body word (139 to 145 bits at
  Sensor-Hub, 270 to 276 at Edge-DSP) is tested in MBIST_W-bit slices: the address is the body
  row in the low bits and the slice index in the bit above it (bit 3 for ARITH0 and ARITH1,
  bit 4 for ARITH2 and PERM, bit 2 for the LSU), and a write stores the write data repeated over
  the word (the writeback specification, "Ports"). A select that names no RAM reads zero.
  ``i_mbist_en`` opens every lane clock gate in the cycle it is high.

  Scan shift and the assertions: while ``i_scan_en`` is high every ``pip_icg`` is forced open
  through its test enable (the lane gates and the register bank gates of the sequencers, the
  permute unit and the shared cluster's units), so the registers behind them load outside their
  functional enables and the block's functional state is not kept (in silicon the scan chains
  overwrite it). The RAM wrappers are neither read nor written, so the VRF, the read data buffer
  and the result queue bodies keep their contents; an MBIST access during the shift is ignored.
  Functional assertions must not fire in this test mode, so there is one rule: every module
  that holds such a gate (``pip_lane`` and the modules with register bank gates), and every
  module that instantiates one of those inside a unit (``pip_seq``, ``pip_perm_fadd``,
  ``pip_fma``, ``pip_div``), writes its concurrent assertions with ``disable iff (!i_rst_n ||
  i_scan_en)``, its ``i_scan_en`` being the top-level pin (``pip_top`` routes it to the lanes,
  the sequencers, the permute unit and the cluster). Modules on a lane's clock without a gate of
  their own (the VRF slice, the VALU lane, the RAM wrappers) load their registers from the
  lane's inputs, which are idle while nothing is dispatched, and keep their assertions. After a
  scan shift the block is reset before functional use; its RAM contents can be read through the
  MBIST port before that reset.

AXI4 attributes
---------------

* INCR bursts (``AxBURST`` = 01) of up to 16 beats for unit-stride, mask and whole-register
  accesses, full-width beats (``AxSIZE`` = log2 of the data width in bytes); a burst never
  crosses a 4 KiB boundary. Strided accesses of the dense class (a positive power-of-two stride
  up to the bus width) use full-width INCR bursts, one per aligned 16-beat block; strided and
  indexed segment accesses one full-width INCR burst per piece (one beat per bus beat the
  segment touches); other strided and indexed accesses one narrow single-beat transfer per
  element.
* ``AxCACHE``: 0011 (normal, non-cacheable, bufferable) for pages the translation reports
  cacheable = 0 and idempotent = 1; 0000 (device, non-bufferable) for non-idempotent pages;
  1111 for cacheable pages. ``AxPROT`` = {0 (data), 1 (non-secure), privileged = priv != U}.
  ``AxLOCK`` = 0, ``AxQOS`` = 0.
* ``ARID``: the read-table entry; returns of different IDs may arrive in any order. ``AWID``: two
  outstanding writes that may overlap use the same ID so the interconnect keeps their order.
* ``RREADY`` and ``BREADY`` are always high: every read beat has a buffer slot reserved when its
  AR is issued.
* The memory port is not coherent in this release: software keeps data shared with the host
  uncached in the host's caches or cleans them before handing it to the vector unit.


Scalar arithmetic port
----------------------

The port executes the host's F, D and M computational instructions in lane 0 of the shared
arithmetic cluster (:doc:`host-interface`, "Scalar arithmetic port"): a request for the FMA, the
FP miscellaneous unit or the multiplier is answered 8 or 9 cycles after its handshake under any
vector load, divide and square root after the iterative divider's time. A host that keeps its
own FPU and multiplier ties ``i_sreq_valid`` to 0; the port then never responds. While a scalar
request is in flight, ``o_quiesce_ack`` stays low.

Control block
-------------

The APB4 port reaches the control block (register map in :doc:`registers`): zero wait states,
PSLVERR on unmapped addresses. ``o_irq`` is the OR of the enabled interrupt status bits (ECC
corrected, ECC uncorrected, bus error, counter overflow). The quiesce request is the OR of the
``i_quiesce_req`` pin and the control block's request bit; ``o_quiesce_ack`` is shown on the pin
and in the status register.

Lane clock gates: the clock of every lane whose ``LANE_CG.EN`` bit is set stops while the block
is idle, with no quiesce and no software action: no instruction in the instruction buffer or
the scoreboard, no dispatch offered, and nothing left in the arithmetic channels, the permute
unit or the LSU (the index reads and read bursts of flushed accesses included). A quiesced block
is idle, so its lanes are gated too. A dispatch offered in cycle d opens every gate for the edge
that ends d+1, before any unit can reach a lane, so no instruction waits for a gate and
``o_disp_ready`` is never held for one. Lane 0 also runs while the scalar arithmetic port has a
request offered or in flight, so the scalar port keeps its latency. The VRF contents are kept.
``LANE_CG.OFF`` shows the closed gates. A reset opens every gate; the reset must last at least
two cycles (see "Clock and reset") so that the lanes see it.

The control block's RD_LAT_HIST counters measure each AXI read burst from its AR handshake to
its first R beat, as seen on the memory port (any interconnect latency between the port and
memory is included).

Boundary checker
----------------

``rtl/top/pip_top_checker.sv`` is a simulation-only checker of the ``pip_top`` boundary,
shipped for integrators. It has only inputs, named like the ``pip_top`` ports it observes, and
holds concurrent assertions of the rules of this document and of :doc:`host-interface`:

- AXI4: ``AxVALID`` held until ``AxREADY`` with stable payload on AR and AW, ``WVALID`` held
  with stable ``WDATA``, ``WSTRB`` and ``WLAST``; INCR bursts of at most 16 beats, full-width
  or narrow, never across a 4 KiB boundary; a W beat only for an AW already accepted (the VPU
  sends W after its AW); ``WLAST`` on the last beat of the burst and on no other; at most 8
  write bursts outstanding; one read burst per ARID at a time; ``RREADY`` and ``BREADY`` high;
  from the memory side, R and B only for outstanding bursts (B after the burst's last W beat)
  and ``RLAST`` on the last beat; no X on any valid or ready after reset.
- Host ports: ``o_disp_tag`` is 0 after reset, counts dispatch handshakes and rewinds to the
  flushed tag; no ``o_disp_ready`` in the cycle after ``i_quiesce_req`` and never with
  ``o_quiesce_ack``; one resolution per dispatched instruction, in tag order, with the field
  values its kind defines; a commit only of a resolved, uncommitted instruction that is not an
  illegal-instruction trap; a flush only of an uncommitted tag (or ``o_disp_tag``) and not of
  the one committed in the same cycle; completions in order and only of committed
  instructions; scalar request ids unique while outstanding and responses only for outstanding
  ids; an ordering request held stable while it waits; ``o_mem_idle`` low in the cycle after
  the dispatch of a vector memory instruction; no X on valids and readies.
- Translation port: request held until ready with stable payload, at most
  ``XLATE_OUTSTANDING`` outstanding, a response only for an outstanding request.
- APB4: ``PENABLE`` only with ``PSEL``, one setup cycle before the access phase, address,
  control and data stable through it, ``PENABLE`` low after the cycle with ``PREADY``; the
  VPU answers every access phase with ``PREADY`` (zero wait states).

The rules the host, the memory system or the APB requester must keep are checked as well as
the VPU's own, so that a violation points at the side that broke it (:doc:`test-plan`,
"Boundary assertions", lists them). Compile ``rtl/top/pip_top_checker.f`` after the
configuration's file list and bind the checker to every ``pip_top`` instance, for example in
the testbench's top module::

    bind pip_top pip_top_checker u_pip_top_checker (.*);

The ports connect by name to the ``pip_top`` ports of the same names. A violation is reported
with ``$error`` naming the rule (``pip_top_checker: R_AR_HOLD violated``); the parameter
``COUNT_ONLY`` = 1 counts violations in ``n_fail[]`` and prints them without ``$error`` (the
checker's own bench uses it). The X rules can fire only in a four-state simulator. The checker
is in no synthesis file list; ``make lint`` checks it with Verilator ``-Wall`` and slang at
both configurations, and the project's top-level harness binds it in every top-level test.
