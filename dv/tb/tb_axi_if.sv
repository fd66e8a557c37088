// tb_axi_if: the AXI4 memory port of pip_top, seen from the slave agent.
interface tb_axi_if
  import pip_pkg::*;
  import pip_cfg_pkg::AXI_DATA_W;
(
    input logic clk
);
  // Write address
  logic                  awvalid;
  logic                  awready;
  logic [  AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [           7:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic                  awlock;
  logic [           3:0] awcache;
  logic [           2:0] awprot;
  logic [           3:0] awqos;
  // Write data
  logic                  wvalid;
  logic                  wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  // Write response
  logic                  bvalid;
  logic                  bready;
  logic [  AXI_ID_W-1:0] bid;
  logic [           1:0] bresp;
  // Read address
  logic                  arvalid;
  logic                  arready;
  logic [  AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [           7:0] arlen;
  logic [           2:0] arsize;
  logic [           1:0] arburst;
  logic                  arlock;
  logic [           3:0] arcache;
  logic [           2:0] arprot;
  logic [           3:0] arqos;
  // Read data
  logic                  rvalid;
  logic                  rready;
  logic [  AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;
endinterface : tb_axi_if
