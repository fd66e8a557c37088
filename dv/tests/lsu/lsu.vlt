// Lint waivers of the LSU bench.
`verilator_config
// Class members are read and written through class handles (ctx.cfg.p_filler, x.tag, ...);
// the used and driven analysis of Verilator does not follow handles and reports them as unused or
// undriven. Applies to the classes of this bench and to the reused agents and env classes.
lint_off -rule UNUSEDSIGNAL -file "*dv/tests/lsu/lsu_*.sv"
lint_off -rule UNDRIVEN -file "*dv/tests/lsu/lsu_*.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/agents/*"
lint_off -rule UNDRIVEN -file "*dv/agents/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/env/*"
lint_off -rule UNDRIVEN -file "*dv/env/*"
