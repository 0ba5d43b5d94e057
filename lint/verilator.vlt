`verilator_config

// the package holds the whole register map; the header check and the testbenches use the rest
lint_off -rule UNUSEDPARAM -file "*rtl/common/sid_pkg.sv"

// the interface instance and its configuration-word array are both named cfg; the array is only
// reached as cfg.cfg, so nothing is hidden
lint_off -rule VARHIDDEN -file "*rtl/common/sid_cfg_if.sv"

// override is a C++ word only, the generated model renames it
lint_off -rule SYMRSVDWORD -file "*rtl/common/sid_trip_if.sv"

// the hysteresis-reference program takes the on-times held since the last sample event, so no unit
// reads their valid strobe; the modulator's unit test checks it
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/sid_switch_if.sv" -match "*'ontime_valid'*"

// the capture buffer plans every memory access a cycle ahead through cap_busy, so only its bound
// checker reads the enable
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/sid_pm_if.sv" -match "*'en_cap'*"

// load points and the running flag are outputs of the modulator that its unit test checks;
// no other unit reads them yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/sid_event_if.sv" -match "*'load_point'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/sid_gate_if.sv" -match "*'running'*"
