`verilator_config

// the package holds the whole register map; the header check and the testbenches use the rest
lint_off -rule UNUSEDPARAM -file "*rtl/common/sid_pkg.sv"

// the interface instance and its configuration-word array are both named cfg; the array is only
// reached as cfg.cfg, so nothing is hidden
lint_off -rule VARHIDDEN -file "*rtl/common/sid_cfg_if.sv"

// override is a C++ word only, the generated model renames it
lint_off -rule SYMRSVDWORD -file "*rtl/common/sid_trip_if.sv"

// consumers of these signals are the hysteresis path and the capture buffer, which are not built yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/sid_comp_if.sv" -match "*'valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/sid_comp_if.sv" -match "*'value'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/sid_vref_if.sv" -match "*'i_alpha_ref'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/sid_vref_if.sv" -match "*'i_beta_ref'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/sid_record_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/sid_cfg_if.sv" -match "*'cap_trigger_sw'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/sid_cfg_if.sv" -match "*'cap_ctrl'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/sid_cfg_if.sv" -match "*'capture_select'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/sid_pm_if.sv" -match "*'en_cap'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/sid_foc_top.sv" -match "*'clk_cap'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/sid_switch_if.sv" -match "*'ontime*"

// the live angle is a field of the capture records, and the capture buffer is not built yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/sid_angle_if.sv" -match "*'theta'*"

// load points and the running flag are outputs of the modulator that its unit test checks;
// no other unit reads them yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/sid_event_if.sv" -match "*'load_point'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/sid_gate_if.sv" -match "*'running'*"
