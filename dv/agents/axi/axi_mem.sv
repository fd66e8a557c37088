// axi_mem: sparse byte-addressed physical memory of the AXI slave agent. Bytes never written
// read as zero, as in the reference model.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class axi_mem;
  bit [7:0] bytes[longint unsigned];

  function bit [7:0] read8(longint unsigned a);
    return bytes.exists(a) ? bytes[a] : 8'h00;
  endfunction

  function void write8(longint unsigned a, bit [7:0] v);
    bytes[a] = v;
  endfunction

  function void clear();
    bytes.delete();
  endfunction

  // 4 KiB page numbers that hold written bytes, in increasing order.
  function void pages(ref longint unsigned pg[$]);
    longint unsigned a;
    longint unsigned last;
    bit have = 0;
    pg.delete();
    if (bytes.first(a) != 0) begin
      do begin
        if (!have || (a >> 12) != last) begin
          last = a >> 12;
          have = 1;
          pg.push_back(last);
        end
      end while (bytes.next(
          a
      ) != 0);
    end
  endfunction
endclass : axi_mem
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
