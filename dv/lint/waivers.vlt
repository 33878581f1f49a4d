`verilator_config

// Package constants serve several units; no single build uses all of them.
lint_off -rule UNUSEDPARAM -file "*lntl_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*lntl_tab_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*lntl_afc_pkg.sv"

// 'abort' only collides with a C++ library name inside Verilator's own output.
lint_off -rule SYMRSVDWORD -file "*lntl_abort_if.sv"

// The LNS8 helpers take a whole byte and some read only its exponent field.
lint_off -rule UNUSEDSIGNAL -file "*lntl_pkg.sv" -match "*function variable*"

// The AFC top names its link of sampled settings after the struct it carries.
lint_off -rule VARHIDDEN -file "*lntl_afc_cfg_if.sv" -match "*'cfg'*"

// The sampled settings travel as one struct, and the stream and probe units
// read some of theirs from the registers at the transfer, so those fields of
// the copy have no reader.
lint_off -rule UNUSEDSIGNAL -file "*lntl_afc_cfg_if.sv" -match "*'cfg'*"

// Lintel-BF: package constants and the resampler table serve several units.
lint_off -rule UNUSEDPARAM -file "*lntl_bf_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*lntl_bf_rs_pkg.sv"

// 'queue' only collides with a C++ library name inside Verilator's own output.
lint_off -rule SYMRSVDWORD -file "*lntl_bf_txq_if.sv"

// The BF links of the tick and the settings are named after the struct or
// pulse they carry.
lint_off -rule VARHIDDEN -file "*lntl_bf_tick_if.sv" -match "*'tick'*"
lint_off -rule VARHIDDEN -file "*lntl_bf_cfg_if.sv" -match "*'cfg'*"

// The agreement unit takes the owner of an epoch from its side bit, so the
// side field of the peer's agreement fields has no reader there.
lint_off -rule UNUSEDSIGNAL -file "*lntl_bf_adopt_if.sv" -match "*'peer'*"
