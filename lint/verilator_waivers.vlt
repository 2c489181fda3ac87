`verilator_config
// Package constants serve both builds, so a build leaves some unused
lint_off -rule UNUSEDPARAM -file "*fm_pkg.sv"
// Generated constant tables are read element by element
lint_off -rule UNUSEDPARAM -file "*fm_nlu_tables_pkg.sv"
