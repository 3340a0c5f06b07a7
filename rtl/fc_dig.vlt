`verilator_config

// fc_pkg is shared with fc_cdu, and fc_dig reads only the beat format and time types of it
lint_off -rule UNUSEDPARAM -file "*/fc_pkg.sv"
