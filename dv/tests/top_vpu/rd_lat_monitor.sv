// rd_lat_monitor: the bench's own read-latency histogram, from the AXI4 handshakes that the
// slave agent sees on pip_top's memory port (doc/units/ctrl.rst, "Performance counters": one
// sample per read burst, the cycles from its AR handshake to its first R beat, a beat in the
// cycle after the handshake being latency 1, saturated at 1023; the bucket bounds of that
// section). It keeps one AR cycle per ARID (each ID has one burst outstanding). A reset
// empties it, as it empties the control block's counters. sample() is called once per cycle
// right after the rising edge and accounts for the cycle that ended.
// The linter's usage analysis does not follow class members that are read or written through
// object handles, nor arguments of pure virtual methods: its unused/undriven warnings are
// waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
class rd_lat_monitor;
  localparam int unsigned NBUCKETS = 8;
  localparam longint unsigned LAT_SAT = 1023;

  virtual tb_axi_if vif;
  virtual tb_clk_if cvif;
  longint unsigned cyc;
  longint unsigned ar_cyc[int unsigned];  // AR cycle of the burst waiting for its first beat
  longint unsigned counts[NBUCKETS];
  longint unsigned n_samples;
  longint unsigned lat_min;
  longint unsigned lat_max;
  longint unsigned ph_min;  // smallest and largest latency since phase_start()
  longint unsigned ph_max;
  longint unsigned ph_samples;

  function new(virtual tb_axi_if v, virtual tb_clk_if c);
    vif  = v;
    cvif = c;
    clear();
  endfunction

  function void clear();
    foreach (counts[b]) counts[b] = 0;
    n_samples = 0;
    lat_min   = '1;
    lat_max   = 0;
    phase_start();
  endfunction

  // Starts a phase: ph_min, ph_max and ph_samples cover the bursts from now on.
  function void phase_start();
    ph_min     = '1;
    ph_max     = 0;
    ph_samples = 0;
  endfunction

  // Bucket of a latency: 0-15, 16-31, 32-63, 64-95, 96-127, 128-191, 192-255, 256 and more.
  static function int unsigned bucket(longint unsigned lat);
    if (lat < 16) return 0;
    if (lat < 32) return 1;
    if (lat < 64) return 2;
    if (lat < 96) return 3;
    if (lat < 128) return 4;
    if (lat < 192) return 5;
    if (lat < 256) return 6;
    return 7;
  endfunction

  function int unsigned buckets_hit();
    int unsigned n = 0;
    foreach (counts[b]) if (counts[b] != 0) n++;
    return n;
  endfunction

  function void sample ();
    cyc++;
    if (!cvif.rst_n) begin
      ar_cyc.delete();
      clear();
      return;
    end
    // A beat ends the wait of an earlier burst; an AR of the same cycle starts a new one.
    if (vif.rvalid && vif.rready) begin
      int unsigned id = int'(vif.rid);
      if (ar_cyc.exists(id)) begin
        longint unsigned lat = cyc - ar_cyc[id];
        if (lat > LAT_SAT) lat = LAT_SAT;
        counts[bucket(lat)]++;
        n_samples++;
        if (lat < lat_min) lat_min = lat;
        if (lat > lat_max) lat_max = lat;
        if (lat < ph_min) ph_min = lat;
        if (lat > ph_max) ph_max = lat;
        ph_samples++;
        ar_cyc.delete(id);
      end
    end
    if (vif.arvalid && vif.arready) ar_cyc[int'(vif.arid)] = cyc;
  endfunction

  task run();
    forever begin
      @(posedge cvif.clk);
      sample ();
    end
  endtask
endclass : rd_lat_monitor
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
