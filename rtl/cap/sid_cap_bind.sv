bind sid_cap sid_cap_checker #(
    .SLOT_W(SLOT_W)
) u_sid_cap_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .arm(arm),
    .rec_valid(rec.valid),
    .rec_data(rec.data),
    .accept(accept),
    .parked(pm.parked),
    .state(state_q),
    .wptr(wptr_q),
    .write(write_q),
    .write_slot(write_slot_q),
    .ram_ce(u_ram.ce_i),
    .ram_we(u_ram.we_i),
    .ram_addr(u_ram.addr_i),
    .ram_wdata(u_ram.wdata_i),
    .ram_read(ram_read),
    .bus_read(bus.read),
    .bus_busy(bus.busy),
    .read_pending(read_q),
    .read_slot(read_slot_q),
    .read_ok(ok_q),
    .done(done_q),
    .cap_busy(pm.cap_busy),
    .en_cap(pm.en_cap)
);
