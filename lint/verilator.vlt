`verilator_config

// the package holds the whole register map; the header check and the testbenches use the rest
lint_off -rule UNUSEDPARAM -file "*rtl/common/sid_pkg.sv"

// the interface instance and its configuration-word array are both named cfg; the array is only
// reached as cfg.cfg, so nothing is hidden
lint_off -rule VARHIDDEN -file "*rtl/common/sid_cfg_if.sv"

// override is a C++ word only, the generated model renames it
lint_off -rule SYMRSVDWORD -file "*rtl/common/sid_trip_if.sv"

// the capture buffer plans every memory access a cycle ahead through cap_busy, so only its bound
// checker reads the enable
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/sid_pm_if.sv" -match "*'en_cap'*"

// the resolver unit is idle whenever its clock stops, so it needs nothing of its enable but the
// clock itself
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/sid_pm_if.sv" -match "*'en_res'*"
