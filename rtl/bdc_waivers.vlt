`verilator_config

// Assertions sample resets through disable iff and $past, which Verilator
// counts as synchronous use of a signal that also resets flops. No design
// flop samples a reset, which the synthesis lint checks separately.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n*"

// Macro models carry the PDK's cell names, which the file names cannot
// match under the project's bdc_ prefix.
lint_off -rule DECLFILENAME -file "*/models/bdc_model_*"
