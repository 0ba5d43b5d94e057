module sid_foc_top
  import sid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic presetn_i,

    // host
    input logic [PADDR_W-1:0] paddr_i,
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [31:0] pwdata_i,
    input logic [3:0] pstrb_i,
    input logic [2:0] pprot_i,
    output logic [31:0] prdata_o,
    output logic pready_o,
    output logic pslverr_o,

    // sigma-delta modulators
    output logic [NUM_CH-1:0] sd_clk_o,
    input logic [NUM_AXES-1:0] sd_clk_ret_i,
    input logic [NUM_CH-1:0] sd_data_i,

    // position sensors
    input logic [NUM_AXES-1:0] enc_a_i,
    input logic [NUM_AXES-1:0] enc_b_i,
    input logic [NUM_AXES-1:0] enc_z_i,
    input logic [3*NUM_AXES-1:0] hall_i,

    // gate drivers
    input logic [NUM_LEGS*NUM_AXES-1:0] drv_fault_ni,
    output logic [NUM_GATES-1:0] gate_o,

    output logic [NUM_IRQ-1:0] irq_o,

    // resolver excitation
    output logic res_exc_o,
    output logic res_exc_en_o
);

  sid_cfg_if cfg ();

  // the active sets return to their reset values with the host
  assign cfg.host_reset = !presetn_i;
  sid_sample_if sample ();
  sid_comp_if comp ();
  sid_event_if events ();
  sid_angle_if angle ();
  sid_job_if job ();
  sid_vref_if vref ();
  sid_switch_if sw ();
  sid_gate_if gate ();
  sid_trip_if trip ();
  sid_fault_if fault ();
  sid_record_if rec ();
  sid_pm_if pm ();
  sid_cap_bus_if cap_bus ();
  sid_res_if res ();
  sid_obs_if obs ();

  logic clk_dp;
  logic clk_cordic;
  logic [NUM_AXES-1:0] clk_axis;
  logic [NUM_AXES-1:0] clk_filter;
  logic clk_res;
  logic clk_cap;

  // host
  sid_host u_host (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .presetn_i(presetn_i),
      .paddr_i(paddr_i),
      .psel_i(psel_i),
      .penable_i(penable_i),
      .pwrite_i(pwrite_i),
      .pwdata_i(pwdata_i),
      .pstrb_i(pstrb_i),
      .pprot_i(pprot_i),
      .prdata_o(prdata_o),
      .pready_o(pready_o),
      .pslverr_o(pslverr_o),
      .irq_o(irq_o),
      .cfg(cfg),
      .cap_bus(cap_bus)
  );

  // power manager and clock gates
  sid_pm u_pm (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .presetn_i(presetn_i),
      .cfg(cfg),
      .pm(pm),
      .angle(angle),
      .clk_dp_o(clk_dp),
      .clk_cordic_o(clk_cordic),
      .clk_axis_o(clk_axis),
      .clk_filter_o(clk_filter),
      .clk_res_o(clk_res),
      .clk_cap_o(clk_cap)
  );

  // sigma-delta bank
  sid_sdm_bank u_sdm (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clk_filter_i(clk_filter),
      .sd_clk_o(sd_clk_o),
      .sd_clk_ret_i(sd_clk_ret_i),
      .sd_data_i(sd_data_i),
      .cfg(cfg),
      .pm(pm),
      .events(events),
      .sample(sample),
      .comp(comp),
      .fault(fault),
      .res(res)
  );

  // resolver excitation, demodulation and tracking
  sid_rdc u_rdc (
      .clk_i(clk_res),
      .rst_ni(rst_ni),
      .res_exc_o(res_exc_o),
      .res_exc_en_o(res_exc_en_o),
      .cfg(cfg),
      .pm(pm),
      .res(res),
      .obs(obs)
  );

  // angle and speed
  sid_angle u_angle (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enc_a_i(enc_a_i),
      .enc_b_i(enc_b_i),
      .enc_z_i(enc_z_i),
      .hall_i(hall_i),
      .cfg(cfg),
      .events(events),
      .angle(angle),
      .fault(fault),
      .res(res),
      .pm(pm)
  );

  sid_cordic u_cordic (
      .clk_i(clk_cordic),
      .rst_ni(rst_ni),
      .pm(pm),
      .angle(angle)
  );

  // loop scheduler and datapath
  sid_sched u_sched (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg(cfg),
      .pm(pm),
      .events(events),
      .sample(sample),
      .angle(angle),
      .job(job),
      .vref(vref),
      .trip(trip),
      .fault(fault),
      .sw(sw)
  );

  sid_dp u_dp (
      .clk_i(clk_dp),
      .rst_ni(rst_ni),
      .cfg(cfg),
      .pm(pm),
      .job(job),
      .vref(vref),
      .sw(sw),
      .rec(rec),
      .obs(obs)
  );

  // modulators
  for (genvar axis_index = 0; axis_index < NUM_AXES; axis_index++) begin : g_pwm
    sid_pwm #(
        .AXIS(axis_index)
    ) u_pwm (
        .clk_i(clk_i),
        .clk_axis_i(clk_axis[axis_index]),
        .rst_ni(rst_ni),
        .cfg(cfg),
        .events(events),
        .vref(vref),
        .comp(comp),
        .sw(sw),
        .trip(trip),
        .gate(gate),
        .pm(pm),
        .angle(angle)
    );
  end

  // protection and gate stage
  sid_prot u_prot (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .drv_fault_ni(drv_fault_ni),
      .gate_o(gate_o),
      .cfg(cfg),
      .comp(comp),
      .fault(fault),
      .gate(gate),
      .trip(trip),
      .pm(pm)
  );

  // capture buffer
  sid_cap u_cap (
      .clk_i(clk_i),
      .clk_cap_i(clk_cap),
      .rst_ni(rst_ni),
      .cfg(cfg),
      .pm(pm),
      .trip(trip),
      .rec(rec),
      .bus(cap_bus)
  );

  // hysteresis fast paths
  for (genvar axis_index = 0; axis_index < NUM_AXES; axis_index++) begin : g_hyst
    sid_hyst #(
        .AXIS(axis_index)
    ) u_hyst (
        .clk_i(clk_axis[axis_index]),
        .rst_ni(rst_ni),
        .cfg(cfg),
        .comp(comp),
        .vref(vref),
        .events(events),
        .sw(sw),
        .trip(trip)
    );
  end

endmodule
