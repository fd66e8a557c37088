// seq_vrf_rd: NQ VRF read ports as the sequencer, cluster-channel and permute-unit benches play
// them (doc/units/vrf.rst, "Read path", with VRF_RD_LAT of the package). The data of a grant
// in cycle t is valid in cycle t + VRF_RD_LAT only, and it is the word the banks read in cycle
// t + VRF_RD_LAT - 2: the stored word before the VRF writes of cycle t when VRF_RD_LAT = 2,
// after them (and before those of t+1) when it is 3.
// Use per cycle c: start(c); response(q, ...) to drive the data of the cycle; grant(q, word)
// for each grant; before_write(vrf) after the grants and before the bench applies the cycle's
// VRF writes, after_write(vrf) once it has applied them.
// Port numbers are int unsigned of which only the bits below NQ index the arrays: the
// linter's unused-bits warning is waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
class seq_vrf_rd #(
    int unsigned NQ = 3
);
  localparam int unsigned LAT = pip_pkg::VRF_RD_LAT;
  localparam int unsigned NSLOT = 8;  // more than VRF_RD_LAT cycles of grants
  localparam int unsigned NW = pip_pkg::VRF_WORDS;

  bit valid[NSLOT][NQ];
  pip_pkg::pip_eg_t data[NSLOT][NQ];
  bit granted[NQ];  // in the current cycle
  int unsigned word[NQ];
  int unsigned cyc;

  function new();
    clear();
  endfunction

  // Nothing in flight (reset).
  function void clear();
    foreach (valid[s, q]) valid[s][q] = 1'b0;
    foreach (granted[q]) granted[q] = 1'b0;
  endfunction

  // The bench knows the two read latencies of the VRF specification.
  static function bit latency_known();
    return LAT == 2 || LAT == 3;
  endfunction

  function void start(int unsigned c);
    cyc = c;
    foreach (granted[q]) granted[q] = 1'b0;
  endfunction

  // Read data of port q in the current cycle (the grant VRF_RD_LAT cycles ago), consumed.
  function void response(int unsigned q, output bit v, output pip_pkg::pip_eg_t d);
    v = valid[cyc%NSLOT][q];
    d = data[cyc%NSLOT][q];
    valid[cyc%NSLOT][q] = 1'b0;
  endfunction

  function void grant(int unsigned q, int unsigned w);
    granted[q] = 1'b1;
    word[q] = w;
    valid[(cyc+LAT)%NSLOT][q] = 1'b1;
  endfunction

  function void capture(const ref pip_pkg::pip_eg_t vrf[NW]);
    foreach (granted[q]) begin
      if (granted[q]) data[(cyc+LAT)%NSLOT][q] = vrf[word[q]];
    end
  endfunction

  function void before_write(const ref pip_pkg::pip_eg_t vrf[NW]);
    if (LAT == 2) capture(vrf);
  endfunction

  function void after_write(const ref pip_pkg::pip_eg_t vrf[NW]);
    if (LAT != 2) capture(vrf);
  endfunction
endclass
/* verilator lint_on UNUSEDSIGNAL */
