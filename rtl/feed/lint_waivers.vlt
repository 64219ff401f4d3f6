`verilator_config

// one waiver a line, each with its reason in a comment above it

// the bridge's package comes in with the round-robin arbiter, which takes only its vector helpers
lint_off -rule UNUSEDPARAM -file "*/bnt_pkg.sv"
