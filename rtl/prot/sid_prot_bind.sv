bind sid_prot sid_prot_checker u_sid_prot_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .gate_o(gate_o),
    .tripped(tripped),
    .safe_short(safe_short),
    .live(live),
    .enable(enable),
    .dead_high(dead_high),
    .dead_low(dead_low),
    .guard_count(off_count_q)
);
