// host_item: one entry of the host's program: a vector instruction with its snapshot (the
// dispatch payload), a scalar memory access that goes through the ordering handshake (and,
// for a traced scalar store, the bytes it writes), or a scalar F, D or M instruction that the
// host sends to the scalar arithmetic port.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class host_item;
  typedef enum int {
    VECTOR,
    SCALAR_LOAD,
    SCALAR_STORE,
    SCALAR_ARITH
  } kind_e;

  kind_e kind = VECTOR;
  int unsigned id;  // position in the program, for messages
  pip_pkg::pip_disp_t disp;
  string name = "";  // mnemonic, for messages
  // Scalar store of a trace: address, size in bytes, data (little-endian)
  longint unsigned st_addr;
  int unsigned st_size;
  logic [63:0] st_data;
  // Scalar arithmetic request (the id is given when it is offered); with sreq_rand set, the
  // scalar port's driver draws a random request when the host reaches the item.
  pip_pkg::pip_sreq_t sreq;
  bit sreq_rand;
  // Cycles the host leaves the instruction uncommitted after its resolution (0: the configured
  // commit delay), as a host does while an older branch is unresolved.
  int unsigned commit_hold;

  function host_item copy();
    host_item c = new();
    c.kind = kind;
    c.id = id;
    c.disp = disp;
    c.name = name;
    c.st_addr = st_addr;
    c.st_size = st_size;
    c.st_data = st_data;
    c.sreq = sreq;
    c.sreq_rand = sreq_rand;
    c.commit_hold = commit_hold;
    return c;
  endfunction

  function string sprint();
    if (kind == SCALAR_ARITH) begin
      return sreq_rand ? $sformatf("#%0d scalar-arith random", id) :
          $sformatf("#%0d scalar-arith %s a=%h b=%h c=%h", id, name, sreq.a, sreq.b, sreq.c);
    end
    if (kind != VECTOR) begin
      return $sformatf("#%0d %s addr=%h", id, kind == SCALAR_LOAD ? "scalar-load" : "scalar-store",
                       st_addr);
    end
    return $sformatf(
        "#%0d %s insn=%h opa=%h sew=%0d lmul=%0d vl=%0d vstart=%0d vma=%0d vta=%0d",
        id,
        name,
        disp.insn,
        disp.opa,
        disp.vtype.vsew,
        disp.vtype.vlmul,
        disp.vl,
        disp.vstart,
        disp.vtype.vma,
        disp.vtype.vta
    );
  endfunction
endclass : host_item
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
