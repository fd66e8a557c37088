// apb_driver: APB4 requester (AMBA APB protocol specification, issue C, chapter 3). Each
// access takes a setup cycle (PSEL, PENABLE low) and access cycles (PENABLE high) until
// PREADY; the response (PRDATA, PSLVERR) is recorded in the item. Checks: PREADY within
// max_wait cycles. step() is called once per cycle right after the rising edge.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class apb_driver;
  typedef enum int {
    IDLE,
    SETUP,
    ACCESS
  } state_e;

  virtual tb_apb_if vif;
  virtual tb_clk_if cvif;
  apb_item          q       [$];
  apb_item          done    [$];
  state_e           st           = IDLE;
  apb_item          cur;
  int unsigned      max_wait     = 16;

  function new(virtual tb_apb_if v, virtual tb_clk_if c);
    vif  = v;
    cvif = c;
  endfunction

  function void push(apb_item it);
    q.push_back(it);
  endfunction

  function bit idle();
    return q.size() == 0 && st == IDLE;
  endfunction

  function void step();
    if (!cvif.rst_n) begin
      st  = IDLE;
      cur = null;
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite <= 1'b0;
      vif.paddr <= '0;
      vif.pwdata <= '0;
      vif.pstrb <= '0;
      vif.pprot <= '0;
      return;
    end
    // Cycle that ended
    if (st == ACCESS) begin
      if (vif.pready) begin
        cur.rdata  = vif.prdata;
        cur.slverr = vif.pslverr;
        cur.done   = 1;
        done.push_back(cur);
        cur = null;
        st  = IDLE;
      end else begin
        cur.wait_cycles++;
        if (cur.wait_cycles > max_wait) begin
          tb_log::error($sformatf("apb: no PREADY after %0d access cycles at %h", max_wait, cur.addr
                        ));
          cur.done = 1;
          done.push_back(cur);
          cur = null;
          st  = IDLE;
        end
      end
    end else if (st == SETUP) begin
      st = ACCESS;
    end
    // Next cycle
    if (st == IDLE && q.size() != 0) begin
      cur = q.pop_front();
      st  = SETUP;
    end
    vif.psel <= (st != IDLE);
    vif.penable <= (st == ACCESS);
    if (st == SETUP) begin
      vif.pwrite <= cur.write;
      vif.paddr  <= cur.addr;
      vif.pwdata <= cur.write ? cur.wdata : '0;
      vif.pstrb  <= cur.write ? cur.strb : '0;
      vif.pprot  <= cur.prot;
    end
  endfunction
endclass : apb_driver
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
