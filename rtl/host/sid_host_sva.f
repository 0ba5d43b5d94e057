rtl/host/sid_host_checker.sv
rtl/host/sid_host_bind.sv
