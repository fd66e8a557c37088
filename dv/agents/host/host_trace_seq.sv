// host_trace_seq: the host program of a Spike trace (doc/units/programs.rst, "Trace format"):
// every I record becomes a vector instruction with its traced operands and CSR snapshot, and
// every S record a scalar store that the host performs through the ordering handshake at its
// place in program order. The header gives the RAM region (accesses outside it fault on
// Spike, so the test places access faults there for fault-only-first loads). Result records
// (W, X, F, C, M) are Spike's and are not needed here: the scoreboard's expected values come
// from the reference model, which is compared with Spike on the same traces by
// dv/spike/model_vs_spike.cpp; the test compares the final memory with Spike's image.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class host_trace_seq extends host_seq;
  string path;  // <trace>.trace
  int unsigned n_vector;
  int unsigned n_scalar;
  int unsigned n_fof_trim;  // fault-only-first loads that Spike trimmed (C c20 records)
  longint unsigned mem_base;  // RAM region of the program run (header)
  longint unsigned mem_size;

  function new(string trace_path);
    path = trace_path;
  endfunction

  // Returns an empty string on success, else the reason.
  function string load();
    int fd;
    byte tag;
    logic [1023:0] big;
    logic [63:0] f[10];
    int rc;
    bit ended = 0;
    fd = $fopen(path, "r");
    if (fd == 0) return $sformatf("cannot open trace %s (run make traces)", path);
    rc = $fscanf(fd, " %c", tag);
    if (rc != 1 || tag != "H") begin
      $fclose(fd);
      return $sformatf("%s: no header record", path);
    end
    rc = $fscanf(fd, " %h %h %h %h %h", f[0], f[1], f[2], f[3], f[4]);
    if (f[0] != 64'(pip_cfg_pkg::VLEN)) begin
      $fclose(fd);
      return $sformatf("%s: VLEN %0d, the configuration has %0d", path, f[0], pip_cfg_pkg::VLEN);
    end
    mem_base = f[2];
    mem_size = f[3];
    if (rc != 5 || mem_size == 0 || mem_base[11:0] != 0 || mem_size[11:0] != 0) begin
      $fclose(fd);
      return $sformatf("%s: malformed header record", path);
    end
    while ($fscanf(
        fd, " %c", tag
    ) == 1) begin
      case (tag)
        "I": begin
          host_item it = new();
          rc = $fscanf(
              fd,
              " %h %h %h %h %h %h %h %h %h %h",
              f[0],
              f[1],
              f[2],
              f[3],
              f[4],
              f[5],
              f[6],
              f[7],
              f[8],
              f[9]
          );
          if (rc != 10) begin
            $fclose(fd);
            return $sformatf("%s: malformed I record after %0d instructions", path, n_vector);
          end
          it.kind = host_item::VECTOR;
          it.id = items.size();
          it.name = "trace";
          it.disp = '0;
          it.disp.pc = f[1];
          it.disp.insn = f[2][31:0];
          it.disp.opa = f[3];
          it.disp.opb = f[4];
          it.disp.vtype.vill = f[5][63];
          it.disp.vtype.vma = f[5][7];
          it.disp.vtype.vta = f[5][6];
          it.disp.vtype.vsew = f[5][5:3];
          it.disp.vtype.vlmul = f[5][2:0];
          it.disp.vl = pip_pkg::pip_vl_t'(f[6]);
          it.disp.vstart = pip_pkg::pip_vl_t'(f[7]);
          it.disp.frm = f[8][2:0];
          it.disp.vxrm = f[9][1:0];
          it.disp.priv = 2'd3;
          items.push_back(it);
          n_vector++;
        end
        "S": begin
          rc = $fscanf(fd, " %h %h %h", f[0], f[1], f[2]);
          void'(add_scalar(1, f[0], int'(f[1]), f[2]));
          n_scalar++;
        end
        "W", "X", "F": rc = $fscanf(fd, " %h %h", f[0], big);
        "C": begin
          rc = $fscanf(fd, " %h %h", f[0], big);
          if (f[0] == 64'hc20) n_fof_trim++;
        end
        "M": rc = $fscanf(fd, " %h %h %h", f[0], f[1], big);
        "E": begin
          rc = $fscanf(fd, " %h %h", f[0], f[1]);
          ended = 1;
          if (f[0] != 0) begin
            $fclose(fd);
            return $sformatf("%s: the program failed on Spike (code %0h)", path, f[0]);
          end
        end
        default: begin
          $fclose(fd);
          return $sformatf("%s: unknown record '%c'", path, tag);
        end
      endcase
    end
    $fclose(fd);
    if (!ended) return $sformatf("%s: no end record (truncated trace)", path);
    if (n_vector == 0) return $sformatf("%s: no vector instruction", path);
    return "";
  endfunction
endclass : host_trace_seq
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
