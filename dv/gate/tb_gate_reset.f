--timescale 1ns/1ps
rtl/common/sid_pkg.sv
rtl/common/fakeram7_256x32.sv
dv/gate/tb_gate_reset.sv
