// tb_mem_ports.svh: the translation port and AXI4 port connections shared by the benches whose
// DUT has pip_top's memory-side ports under pip_top's names (tb_harness: pip_top; tb_lsu:
// pip_lsu): TB_MEM_PORTS connects them by name to the bench interfaces u_xlate_if (tb_xlate_if)
// and u_axi_if (tb_axi_if). It stands in the DUT's port list, followed by a comma.
`ifndef TB_MEM_PORTS_SVH
`define TB_MEM_PORTS_SVH
`define TB_MEM_PORTS \
      /* Translation port */                           \
      .o_xreq_valid       (u_xlate_if.xreq_valid),        \
      .i_xreq_ready       (u_xlate_if.xreq_ready),        \
      .o_xreq_vpn         (u_xlate_if.xreq.vpn),          \
      .o_xreq_store       (u_xlate_if.xreq.store),        \
      .o_xreq_priv        (u_xlate_if.xreq.priv),         \
      .i_xrsp_valid       (u_xlate_if.xrsp_valid),        \
      .i_xrsp_ppn         (u_xlate_if.xrsp.ppn),          \
      .i_xrsp_page_fault  (u_xlate_if.xrsp.page_fault),   \
      .i_xrsp_access_fault(u_xlate_if.xrsp.access_fault), \
      .i_xrsp_idempotent  (u_xlate_if.xrsp.idempotent),   \
      .i_xrsp_cacheable   (u_xlate_if.xrsp.cacheable),    \
      /* AXI4 write address */                         \
      .o_axi_awvalid      (u_axi_if.awvalid),             \
      .i_axi_awready      (u_axi_if.awready),             \
      .o_axi_awid         (u_axi_if.awid),                \
      .o_axi_awaddr       (u_axi_if.awaddr),              \
      .o_axi_awlen        (u_axi_if.awlen),               \
      .o_axi_awsize       (u_axi_if.awsize),              \
      .o_axi_awburst      (u_axi_if.awburst),             \
      .o_axi_awlock       (u_axi_if.awlock),              \
      .o_axi_awcache      (u_axi_if.awcache),             \
      .o_axi_awprot       (u_axi_if.awprot),              \
      .o_axi_awqos        (u_axi_if.awqos),               \
      /* AXI4 write data */                            \
      .o_axi_wvalid       (u_axi_if.wvalid),              \
      .i_axi_wready       (u_axi_if.wready),              \
      .o_axi_wdata        (u_axi_if.wdata),               \
      .o_axi_wstrb        (u_axi_if.wstrb),               \
      .o_axi_wlast        (u_axi_if.wlast),               \
      /* AXI4 write response */                        \
      .i_axi_bvalid       (u_axi_if.bvalid),              \
      .o_axi_bready       (u_axi_if.bready),              \
      .i_axi_bid          (u_axi_if.bid),                 \
      .i_axi_bresp        (u_axi_if.bresp),               \
      /* AXI4 read address */                          \
      .o_axi_arvalid      (u_axi_if.arvalid),             \
      .i_axi_arready      (u_axi_if.arready),             \
      .o_axi_arid         (u_axi_if.arid),                \
      .o_axi_araddr       (u_axi_if.araddr),              \
      .o_axi_arlen        (u_axi_if.arlen),               \
      .o_axi_arsize       (u_axi_if.arsize),              \
      .o_axi_arburst      (u_axi_if.arburst),             \
      .o_axi_arlock       (u_axi_if.arlock),              \
      .o_axi_arcache      (u_axi_if.arcache),             \
      .o_axi_arprot       (u_axi_if.arprot),              \
      .o_axi_arqos        (u_axi_if.arqos),               \
      /* AXI4 read data */                             \
      .i_axi_rvalid       (u_axi_if.rvalid),              \
      .o_axi_rready       (u_axi_if.rready),              \
      .i_axi_rid          (u_axi_if.rid),                 \
      .i_axi_rdata        (u_axi_if.rdata),               \
      .i_axi_rresp        (u_axi_if.rresp),               \
      .i_axi_rlast        (u_axi_if.rlast)
`endif  // TB_MEM_PORTS_SVH
