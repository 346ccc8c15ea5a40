`verilator_config

// Padding bits of the last macro column are written as zero and never read
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/mrm_ram_*.v" -match "*'padded_rd_data'*"

// Only the macro path of the two-port RAM has a write stage to reset
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/mrm_ram_1r1w.v" -match "*'rst_n'*"
