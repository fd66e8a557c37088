// Settings of the line and branch coverage instrumentation that every test build carries
// (dv/run_tests.py passes this file with --coverage-line), and the coverage target's exclusions:
// this file is their only list. dv/coverage/cov_report.py reads the coverage_off lines below
// and the report-region lines (regions of source lines, applied to the data, not at build),
// each with the comment above it as its reason, drops those points from the figures and
// prints them. Reasons the requirements allow: the generated register block, technology
// models, assertion-only code; any other exclusion states why.
`verilator_config

// Assertion-only code: every region of rtl/ from `ifndef SYNTHESIS to its `endif holds a
// module's concurrent assertions and the functions and signals that only they use.
// report-region: `ifndef SYNTHESIS

// Not measurable: an if, else or case arm whose statement is a return (a function's early exit,
// e.g. nf_div's shift cases and axcache of pip_lsu_pkg). Verilator's --coverage-line places the
// arm's counter after the arm's statements, so the return leaves the function before it and the
// count stays 0 however often the arm runs (a two-function example, one with early returns and
// one assigning a result returned once, gives 0 against the true counts; every such arm of
// rtl/ reads 0 in every test). Their function is checked by the benches of their units (the
// AXI monitor compares AxCACHE with the page attributes on every burst; nf_div's cases set the
// page-boundary element of every span access and of segments of 2, 4 and 8 fields). The report
// lists them in return_arms.txt and fails if one is ever counted.
// report-arm: return

// The coverage target measures the RTL (rtl/). The testbench, the reference model's packages
// and Verilator's library are not instrumented, so the slow-down is the RTL's share only.
coverage_off -file "*dv/*"

// Line coverage counts both arms of every conditional operator; where such an operator
// drives some bits of a vector from other bits of it (the VRF arbiter's priority matrix), the
// simulator can no longer order those bits one by one and evaluates the vector by iteration
// until it settles (UNOPTFLAT, a warning about speed). The top-level and VRF tests check the
// results. The counting trees below, where this changed results, are not instrumented.
lint_off -rule UNOPTFLAT -file "*rtl/?*"

// Generated register block (PeakRDL-regblock, from rtl/ctrl/pip_regs.rdl).
coverage_off -file "*rtl/ctrl/pip_ctrl_regs.sv"
// Generated register block package (PeakRDL-regblock, from rtl/ctrl/pip_regs.rdl).
coverage_off -file "*rtl/ctrl/pip_ctrl_regs_pkg.sv"
// Technology model: simulation model of the ASAP7 fakeram macro (replaced by the macro).
coverage_off -file "*rtl/common/pip_fakeram_model.sv"
// Technology model: simulation model of the ASAP7 fakeregfile macro (replaced by the macro).
coverage_off -file "*rtl/common/pip_fakeregfile_model.sv"
// Technology mapping onto the ASAP7 1R1W macros: its only points are in the macro-selection
// function, which elaboration evaluates (no simulation reaches them).
coverage_off -file "*rtl/common/pip_ram_macro_1r1w.sv"
// Technology mapping onto the ASAP7 one-port macros (as pip_ram_macro_1r1w).
coverage_off -file "*rtl/common/pip_ram_macro_1rw.sv"
// Elaboration-only code: every function of the segment block layout's table package builds a
// constant table or a fixed byte selection at elaboration (LSU specification, "Segment
// accesses", "Block layout"); no simulation reaches its lines. The tables' use at run time
// (seg_rot, seg_rows of pip_lsu_pkg) stays measured.
coverage_off -file "*rtl/pkg/pip_lsu_seg_pkg.sv"
// Assertion-only code: the boundary checker, never synthesized.
coverage_off -file "*rtl/top/pip_top_checker.sv"
// Not instrumentable: once the conditional operators of this counting tree are instrumented,
// the simulator no longer breaks the bit-level combinational cycles of its vectors (UNOPTFLAT),
// and values downstream are sampled before they settle (pip_fma_norm's normalization
// assertion then fails in the FMA bench). Its function is checked by the common_count bench.
coverage_off -file "*rtl/common/pip_lzc.sv"
// Not instrumentable: as pip_lzc (counting tree, bit-level cycles).
coverage_off -file "*rtl/common/pip_popcount.sv"
// Not instrumentable: as pip_lzc (carry-save tree, bit-level cycles); checked by the FMA bench.
coverage_off -file "*rtl/cluster/pip_fma_csa.sv"
