// Simulation models of the ASAP7 RAM macros under the macros' names, for gate-level
// simulation of a netlist (make smoke NETLIST=...). They instantiate the project's models in
// rtl/common, which the configuration's file list brings. Never part of a synthesis, lint or
// RTL simulation file list: there the macro names are the kit's cells. The one-port fakeram
// macros have no model here: no RAM of either configuration is built from them.
dv/macros/fakeregfile_32x46.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_128x64.sv
