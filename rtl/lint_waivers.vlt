`verilator_config

// one waiver a line, each with its reason in a comment above it
