rtl/host/sid_host_axis.sv
rtl/host/sid_host_lend.sv
rtl/host/sid_host_res.sv
rtl/host/sid_host_obs.sv
rtl/host/sid_host.sv
