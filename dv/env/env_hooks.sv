// env_hooks: the environment's side of host_hooks. Every change of the system state that the
// model must also see goes through here: the trap handler's repair of a faulting page, a
// scalar store of the host, and the re-synchronization of the model after a reset (the
// model's memory becomes the AXI memory, with the current page map, faults and error ranges).
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class env_hooks extends host_hooks;
  int          h;
  xlate_table  tbl;
  axi_mem      mem;
  axi_slave    axi;
  int unsigned built_classes;
  int unsigned n_fix;
  int unsigned n_sstore;

  function new(int model, xlate_table t, axi_mem m, axi_slave a, int unsigned built);
    h = model;
    tbl = t;
    mem = m;
    axi = a;
    built_classes = built;
  endfunction

  virtual function void fix_fault(longint unsigned va, bit store);
    longint unsigned vpn = va >> 12;
    if (store) tbl.fault_st.delete(vpn);
    else tbl.fault_ld.delete(vpn);
    set_model_fault(vpn);
    n_fix++;
  endfunction

  function void set_model_fault(longint unsigned vpn);
    int ld = tbl.fault_ld.exists(vpn) ? int'(tbl.fault_ld[vpn]) : 0;
    int st = tbl.fault_st.exists(vpn) ? int'(tbl.fault_st[vpn]) : 0;
    pip_model_dpi_pkg::pip_model_set_page_fault(h, vpn << 12, ld, st);
  endfunction

  virtual function void scalar_store(longint unsigned addr, int unsigned size, logic [63:0] data);
    for (int unsigned i = 0; i < size; i++) begin
      mem.write8(addr + longint'(i), data[8*i+:8]);
      pip_model_dpi_pkg::pip_model_mem_write8(h, addr + longint'(i), int'(data[8*i+:8]));
    end
    n_sstore++;
  endfunction

  // Writes a byte into both memories (initialization).
  function void init8(longint unsigned pa, bit [7:0] v);
    mem.write8(pa, v);
    pip_model_dpi_pkg::pip_model_mem_write8(h, pa, int'(v));
  endfunction

  // Model state after pip_model_reset: the AXI memory, maps, faults and error ranges.
  function void sync_model();
    longint unsigned a;
    longint unsigned vpn;
    pip_model_dpi_pkg::pip_model_set_built_classes(h, int'(built_classes));
    if (mem.bytes.first(a) != 0) begin
      do pip_model_dpi_pkg::pip_model_mem_write8(h, a, int'(mem.bytes[a]));
          while (mem.bytes.next(a) != 0);
    end
    if (tbl.map.first(vpn) != 0) begin
      do pip_model_dpi_pkg::pip_model_map_page(h, vpn << 12, tbl.map[vpn] << 12);
          while (tbl.map.next(vpn) != 0);
    end
    if (tbl.fault_ld.first(vpn) != 0) begin
      do set_model_fault(vpn); while (tbl.fault_ld.next(vpn) != 0);
    end
    if (tbl.fault_st.first(vpn) != 0) begin
      do set_model_fault(vpn); while (tbl.fault_st.next(vpn) != 0);
    end
    foreach (axi.errs[i]) begin
      pip_model_dpi_pkg::pip_model_add_bus_error(h, axi.errs[i].lo, axi.errs[i].hi,
                                                 int'(axi.errs[i].resp));
    end
  endfunction
endclass : env_hooks
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
