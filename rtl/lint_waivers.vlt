`verilator_config

// one waiver a line, each with its reason in a comment above it

// the release index is for the tracker testbench and waveforms; the buffer needs only the slots
lint_off -rule UNUSEDSIGNAL -file "*/bnt_iocb.sv" -match "*'rel_idx'*"
