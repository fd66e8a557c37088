// test_apb_idle: the control block is not built in this release step; its documented idle
// response (doc/integration.rst, "Ports whose unit is not built yet") is checked on random
// APB4 reads and writes: PREADY in the first access cycle, PSLVERR = 1, PRDATA = 0, and
// o_irq = 0 throughout.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class test_apb_idle extends test_base;
  apb_item items[$];

  function new();
    super.new();
    name = "apb_idle";
  endfunction

  virtual function string prepare();
    for (int i = 0; i < 64; i++) begin
      apb_item it = new();
      it.write = 1'($urandom);
      it.addr  = 12'($urandom) & 12'hFFC;
      it.wdata = $urandom;
      it.strb  = 4'($urandom);
      it.prot  = 3'($urandom);
      items.push_back(it);
      e.apb.push(it);
    end
    return "";
  endfunction

  virtual task body();
    int unsigned n = 0;
    e.wait_cycles(20);
    while (!e.apb.idle() && n < 2000) begin
      e.wait_cycles(1);
      if (e.pvif.irq) tb_log::error("o_irq high while the control block is not built");
      n++;
    end
  endtask

  virtual function string check();
    foreach (items[i]) begin
      apb_item it = items[i];
      if (!it.done) return $sformatf("APB access %0d did not complete", i);
      if (it.wait_cycles != 0 || !it.slverr || (!it.write && it.rdata != 0)) begin
        return $sformatf(
            "APB %s at %h: %0d wait cycles, PSLVERR %0d, PRDATA %h (idle response: 0, 1, 0)",
            it.write ? "write" : "read",
            it.addr,
            it.wait_cycles,
            it.slverr,
            it.rdata
        );
      end
    end
    return "";
  endfunction
endclass : test_apb_idle
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
