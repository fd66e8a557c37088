// tb_probe_pkg: virtual interfaces of the probes bound into pip_top's units. Each bound probe
// module writes its handle here at time 0; the environment reads them after time 0.
package tb_probe_pkg;
  virtual tb_wb_probe_if g_wb_vif;
  virtual tb_vrf_probe_if g_vrf_vif;
  virtual tb_bus_probe_if g_bus_vif;
endpackage : tb_probe_pkg
