`verilator_config

// the retry limit belongs to stream failure handling, which no unit implements yet
lint_off -rule UNUSEDPARAM -file "*/thr_pkg.sv" -match "*RETRY_LIMIT*"
