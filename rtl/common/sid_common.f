rtl/common/sid_pkg.sv
rtl/common/sid_cfg_if.sv
rtl/common/sid_sample_if.sv
rtl/common/sid_comp_if.sv
rtl/common/sid_event_if.sv
rtl/common/sid_angle_if.sv
rtl/common/sid_job_if.sv
rtl/common/sid_vref_if.sv
rtl/common/sid_switch_if.sv
rtl/common/sid_gate_if.sv
rtl/common/sid_trip_if.sv
rtl/common/sid_fault_if.sv
rtl/common/sid_record_if.sv
rtl/common/sid_cap_bus_if.sv
rtl/common/sid_res_if.sv
rtl/common/sid_obs_if.sv
rtl/common/sid_pm_if.sv
rtl/common/sid_sync.sv
rtl/common/sid_clock_gate.sv
rtl/common/sid_prefix_adder.sv
rtl/common/sid_ram_sp.sv
rtl/common/fakeram7_256x32.sv
