rtl/host/sid_host_axis.sv
rtl/host/sid_host.sv
