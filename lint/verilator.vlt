// Waivers of Verilator warnings, used by lint and by test builds. Each waiver is a line
//   lint_off -rule <RULE> -file "*<path from the repository root>" -match "<message>"
// preceded by a comment that gives its reason.
`verilator_config
