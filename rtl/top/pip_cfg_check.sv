// pip_cfg_check: elaboration-time check of the configuration package.
//
// Stops elaboration with an error when pip_cfg_pkg holds a combination the design does not
// support. No ports, no logic: instantiated once in pip_top.
module pip_cfg_check
  import pip_cfg_pkg::*;
  import pip_pkg::*;
();

  if (ELEN != 64) begin : g_elen
    $error("pip_cfg_check: ELEN must be 64");
  end
  if (!(NLANES inside {2, 4})) begin : g_lanes
    $error("pip_cfg_check: NLANES must be 2 or 4");
  end
  if ((VLEN < DLEN) || (VLEN % DLEN != 0) || ((VLEN & (VLEN - 1)) != 0)) begin : g_vlen
    $error("pip_cfg_check: VLEN must be a power of two and a multiple of DLEN");
  end
  if (EGS_PER_REG > 2) begin : g_egs
    $error("pip_cfg_check: at most two element groups per register are supported");
  end
  if (AXI_DATA_W != DLEN) begin : g_axi
    $error("pip_cfg_check: AXI_DATA_W must equal DLEN (one beat per element group)");
  end
  if ((RT_ENTRIES < 2) || (RT_ENTRIES > 32)) begin : g_rt
    $error("pip_cfg_check: RT_ENTRIES must be in 2..32");
  end
  if (WR_BURSTS != 8) begin : g_wr
    $error("pip_cfg_check: WR_BURSTS must be 8");
  end
  if ((RDB_BEATS < 16) || ((RDB_BEATS & (RDB_BEATS - 1)) != 0)) begin : g_rdb
    $error("pip_cfg_check: RDB_BEATS must be a power of two of at least 16 (one burst)");
  end
  if (!(IB_DEPTH inside {8, 16})) begin : g_ib
    $error("pip_cfg_check: IB_DEPTH must be 8 or 16");
  end
  if (SB_DEPTH != 8) begin : g_sb
    $error("pip_cfg_check: SB_DEPTH must be 8");
  end
  if ((PADDR_W < 32) || (PADDR_W > 56)) begin : g_pa
    $error("pip_cfg_check: PADDR_W must be in 32..56");
  end
  if ((BANK_ROWS < 2) || (VRF_WORDS % NBANKS != 0)) begin : g_banks
    $error("pip_cfg_check: the VRF must fill four banks of at least two rows");
  end

endmodule : pip_cfg_check
