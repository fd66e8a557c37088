// Waivers of Verilator warnings, used by lint and by test builds. Each waiver is a line
//   lint_off -rule <RULE> -file "*<path from the repository root>" -match "<message>"
// preceded by a comment that gives its reason.
`verilator_config

// The packages define every encoding, unit index and requester index of the architecture;
// constants of units not built yet, and table entries the decoder does not compare against,
// are unused by design.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
