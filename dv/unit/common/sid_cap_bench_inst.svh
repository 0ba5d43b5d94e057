// The includer declares the clocks, BENCH_NAME, WATCHDOG_CYCLES, the tb_ stimulus and the
// five interfaces under the names used here.
sid_cap_bench #(
    .NAME(BENCH_NAME),
    .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
) u_bench (
    .clk_o(clk),
    .clk_cap_o(clk_cap),
    .rst_ni(tb_rst_n),
    .arm_i(tb_arm),
    .fault_trigger_i(tb_fault_enable),
    .post_i(tb_post),
    .sw_trigger_i(tb_sw_trigger),
    .select_i(tb_select),
    .tripped_i(tb_tripped),
    .parked_i(tb_parked),
    .record_valid_i(tb_rec_valid),
    .record_data_i(tb_rec_data),
    .read_i(tb_read),
    .slot_i(tb_slot),
    .word_i(tb_word),
    .cfg(cfg),
    .pm(pm),
    .trip(trip),
    .rec(rec),
    .bus(bus)
);
