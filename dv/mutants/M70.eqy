# the rail flag reaches res_rail_o only together with data_fresh, and the write that first sets
# data_fresh after a reset also writes the flag, so its reset value is never read. The flag and its
# aliases are left unmatched, and data_fresh is merged into the partitions that read it. The proof
# runs the filter clock with the axis clock, which holds at that write because a channel is active
# only while its filter domain is enabled.
[match *]
gold-nomatch *u_data.g_rail.rail_q
gate-nomatch *u_data.g_rail.rail_q
gold-nomatch *u_data.rail_o
gate-nomatch *u_data.rail_o
gold-nomatch rail
gate-nomatch rail

[partition *]
sticky *data_fresh*
