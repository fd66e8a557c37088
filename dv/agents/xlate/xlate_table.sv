// xlate_table: the page table of the translation agent: virtual page -> physical page
// (identity unless mapped, truncated to PPN_W bits as satp Bare does), faults per page and
// access direction (page fault or access fault), and attributes per page (idempotent,
// cacheable). The environment mirrors maps and faults into the reference model.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class xlate_table;
  typedef enum int {
    FAULT_NONE   = 0,
    FAULT_PAGE   = 1,
    FAULT_ACCESS = 2
  } fault_e;

  longint unsigned map[longint unsigned];  // vpn -> ppn
  fault_e fault_ld[longint unsigned];
  fault_e fault_st[longint unsigned];
  bit device[longint unsigned];  // vpn -> not idempotent
  bit cacheable = 1;  // attribute of every page

  function longint unsigned ppn_of(longint unsigned vpn);
    if (map.exists(vpn)) return map[vpn];
    return vpn & ((64'd1 << pip_pkg::PPN_W) - 1);
  endfunction

  function pip_pkg::pip_xrsp_t lookup(longint unsigned vpn, bit store);
    pip_pkg::pip_xrsp_t r;
    fault_e f = FAULT_NONE;
    r = '0;
    r.ppn = pip_pkg::PPN_W'(ppn_of(vpn));
    if (store && fault_st.exists(vpn)) f = fault_st[vpn];
    if (!store && fault_ld.exists(vpn)) f = fault_ld[vpn];
    r.page_fault = (f == FAULT_PAGE);
    r.access_fault = (f == FAULT_ACCESS);
    r.idempotent = !(device.exists(vpn) && device[vpn]);
    r.cacheable = cacheable;
    return r;
  endfunction

  // AxCACHE the VPU must use for a physical page (doc/integration.rst, "AXI4 attributes"):
  // returns 0 if the page has no known virtual page.
  function bit axcache_of_ppn(longint unsigned ppn, output logic [3:0] cache);
    longint unsigned vpn;
    bit found = 0;
    if (map.first(vpn) != 0) begin
      do begin
        if (map[vpn] == ppn) begin
          found = 1;
          break;
        end
      end while (map.next(
          vpn
      ) != 0);
    end
    if (!found) begin
      if (map.exists(ppn)) return 0;  // that virtual page is mapped elsewhere
      vpn = ppn;
    end
    if (device.exists(vpn) && device[vpn]) cache = 4'b0000;
    else if (cacheable) cache = 4'b1111;
    else cache = 4'b0011;
    return 1;
  endfunction
endclass : xlate_table
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
