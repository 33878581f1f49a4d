`verilator_config

// Package constants serve several units; a build of one unit leaves some unused.
lint_off -rule UNUSEDPARAM -file "*/rtl/lntl_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/rtl/lntl_tab_pkg.sv"

