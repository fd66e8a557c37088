// pip_cfg_pkg (Edge-DSP): configuration constants of the main configuration.
//
// Every configuration has its own copy of this package with the same name and the same
// constants; a configuration is selected by its file list (rtl/edge_dsp.f). All widths and
// types of the design are derived from these values in pip_pkg. Legal combinations are
// checked at elaboration by pip_cfg_check.
package pip_cfg_pkg;

  localparam string CFG_NAME = "edge_dsp";

  // Vector register length and lane organisation
  localparam int unsigned VLEN = 512;  // bits per vector register
  localparam int unsigned ELEN = 64;  // widest element
  localparam int unsigned NLANES = 4;  // 64-bit lanes

  // Memory port
  localparam int unsigned AXI_DATA_W = 256;  // AXI4 data width
  localparam int unsigned PADDR_W = 56;  // physical address width
  localparam int unsigned RT_ENTRIES = 24;  // read table entries = read bursts in flight
  localparam int unsigned WR_BURSTS = 8;  // write bursts in flight
  // Read data buffer beats: full R rate up to 252 cycles of read latency (LSU specification,
  // "Queue and buffer sizes")
  localparam int unsigned RDB_BEATS = 256;

  // Instruction flow
  localparam int unsigned IB_DEPTH = 16;  // instruction buffer entries
  localparam int unsigned SB_DEPTH = 8;  // scoreboard entries (instructions executing)
  localparam int unsigned XLATE_OUTSTANDING = 4;  // translation requests in flight

endpackage : pip_cfg_pkg
