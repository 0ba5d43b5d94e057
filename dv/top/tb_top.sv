module tb_top;
  timeunit 1ns; timeprecision 1ps;
  import sid_pkg::*;

  localparam real CLOCK_PERIOD_NS = 2.5;

  // clock and resets
  logic clk = 1'b0;
  logic rst_n;
  logic presetn;

  always #(CLOCK_PERIOD_NS / 2.0) clk = ~clk;

  // pins
  logic [PADDR_W-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic [NUM_CH-1:0] sd_clk;
  logic [NUM_AXES-1:0] sd_clk_ret;
  logic [NUM_CH-1:0] sd_data;
  logic [NUM_CH-1:0] sd_ret_channel;
  logic [NUM_AXES-1:0] enc_a;
  logic [NUM_AXES-1:0] enc_b;
  logic [NUM_AXES-1:0] enc_z;
  logic [3*NUM_AXES-1:0] hall;
  logic [NUM_LEGS*NUM_AXES-1:0] drv_fault_n;
  logic [NUM_GATES-1:0] gate;
  logic [NUM_IRQ-1:0] irq;
  logic res_exc;
  logic res_exc_en;

`ifdef SID_GATE_LEVEL
  // The netlist drives the pins. The RTL runs beside it on the same inputs, so that the
  // monitors and checkers that read the design's interfaces read the RTL, and every output
  // of the two is compared in every cycle.
  logic [31:0] rtl_prdata;
  logic rtl_pready;
  logic rtl_pslverr;
  logic [NUM_CH-1:0] rtl_sd_clk;
  logic [NUM_GATES-1:0] rtl_gate;
  logic [NUM_IRQ-1:0] rtl_irq;
  logic rtl_res_exc;
  logic rtl_res_exc_en;

  sid_foc_top_netlist u_netlist (
      .clk_i(clk),
      .rst_ni(rst_n),
      .presetn_i(presetn),
      .paddr_i(paddr),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .pwdata_i(pwdata),
      .pstrb_i(pstrb),
      .pprot_i(pprot),
      .prdata_o(prdata),
      .pready_o(pready),
      .pslverr_o(pslverr),
      .sd_clk_o(sd_clk),
      .sd_clk_ret_i(sd_clk_ret),
      .sd_data_i(sd_data),
      .enc_a_i(enc_a),
      .enc_b_i(enc_b),
      .enc_z_i(enc_z),
      .hall_i(hall),
      .drv_fault_ni(drv_fault_n),
      .gate_o(gate),
      .irq_o(irq),
      .res_exc_o(res_exc),
      .res_exc_en_o(res_exc_en)
  );

  sid_foc_top u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .presetn_i(presetn),
      .paddr_i(paddr),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .pwdata_i(pwdata),
      .pstrb_i(pstrb),
      .pprot_i(pprot),
      .prdata_o(rtl_prdata),
      .pready_o(rtl_pready),
      .pslverr_o(rtl_pslverr),
      .sd_clk_o(rtl_sd_clk),
      .sd_clk_ret_i(sd_clk_ret),
      .sd_data_i(sd_data),
      .enc_a_i(enc_a),
      .enc_b_i(enc_b),
      .enc_z_i(enc_z),
      .hall_i(hall),
      .drv_fault_ni(drv_fault_n),
      .gate_o(rtl_gate),
      .irq_o(rtl_irq),
      .res_exc_o(rtl_res_exc),
      .res_exc_en_o(rtl_res_exc_en)
  );
`else
  sid_foc_top u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .presetn_i(presetn),
      .paddr_i(paddr),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .pwdata_i(pwdata),
      .pstrb_i(pstrb),
      .pprot_i(pprot),
      .prdata_o(prdata),
      .pready_o(pready),
      .pslverr_o(pslverr),
      .sd_clk_o(sd_clk),
      .sd_clk_ret_i(sd_clk_ret),
      .sd_data_i(sd_data),
      .enc_a_i(enc_a),
      .enc_b_i(enc_b),
      .enc_z_i(enc_z),
      .hall_i(hall),
      .drv_fault_ni(drv_fault_n),
      .gate_o(gate),
      .irq_o(irq),
      .res_exc_o(res_exc),
      .res_exc_en_o(res_exc_en)
  );
`endif

  // host
  sid_apb_master #(
      .ADDR_W(PADDR_W)
  ) u_apb (
      .clk_i(clk),
      .paddr_o(paddr),
      .psel_o(psel),
      .penable_o(penable),
      .pwrite_o(pwrite),
      .pwdata_o(pwdata),
      .pstrb_o(pstrb),
      .pprot_o(pprot),
      .prdata_i(prdata),
      .pready_i(pready),
      .pslverr_i(pslverr)
  );

  sid_apb_checker #(
      .ADDR_W(PADDR_W)
  ) u_apb_check (
      .clk_i(clk),
      .presetn_i(presetn),
      .paddr_i(paddr),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .pwdata_i(pwdata),
      .pstrb_i(pstrb),
      .pprot_i(pprot),
      .prdata_i(prdata),
      .pready_i(pready),
      .pslverr_i(pslverr)
  );

  // gate drivers
  sid_gate_driver_model #(
      .NUM_AXES(NUM_AXES)
  ) u_driver (
      .clk_i(clk),
      .gate_i(gate),
      .drv_fault_no(drv_fault_n)
  );

  // latency and datapath enable, measured on the interfaces that the specification names
  sid_loop_monitor u_loop_monitor (
      .clk_i(clk),
      .rst_ni(rst_n),
      .sample_valid_i(u_dut.sample.valid),
      .compares_ready_i(u_dut.events.compares_ready),
      .vref_valid_i(u_dut.vref.valid),
      .job_issue_i(u_dut.job.issue),
      .job_kind_i(u_dut.job.kind),
      .job_axis_i(u_dut.job.axis),
      .job_law_i(u_dut.job.law),
      .job_hold_i(u_dut.job.hold),
      .en_dp_i(u_dut.pm.en_dp),
      .paddr_i(paddr),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite)
  );

  // cover points of the control rows of the test plan
  sid_cover_control u_cover_control (
      .clk_i(clk),
      .rst_ni(rst_n),
      .job_issue_i(u_dut.job.issue),
      .job_kind_i(u_dut.job.kind),
      .job_axis_i(u_dut.job.axis),
      .job_law_i(u_dut.job.law),
      .job_done_i(u_dut.job.done),
      .ref_dq_i(u_dut.cfg.ref_dq),
      .prm_i(u_dut.cfg.prm),
      .cfg_i(u_dut.cfg.cfg),
      .commit_pending_i(u_dut.cfg.commit_pending),
      .angle_src_i(u_dut.cfg.angle_src),
      .sdm_div_i(u_dut.cfg.sdm_div),
      .evt_index_i(u_dut.cfg.evt_index),
      .dp_status_i(u_dut.cfg.dp_status),
      .enc_status_i(u_dut.cfg.enc_status),
      .pwm_status_i(u_dut.cfg.pwm_status),
      .sample_event_i(u_dut.events.sample_event),
      .job_event_i(u_dut.events.job_event),
      .request_i(u_dut.gate.request),
      .dead_high_i(u_dut.gate.dead_high),
      .dead_low_i(u_dut.gate.dead_low),
      .tripped_i(u_dut.trip.tripped),
      .override_i(u_dut.trip.override),
      .hyst_active_i(u_dut.sw.hyst_active),
      .en_dp_i(u_dut.pm.en_dp)
  );

  // cover points of the protection, scheduler, capture, park and reset rows of the test plan
  sid_cover_system u_cover_system (
      .clk_i(clk),
      .rst_ni(rst_n),
      .presetn_i(presetn),
      .psel_i(psel),
      .gate_i(gate),
      .drv_fault_ni(drv_fault_n),
      .axis_enable_i(u_dut.cfg.axis_enable),
      .safe_state_i(u_dut.cfg.safe_state),
      .rearm_i(u_dut.cfg.rearm),
      .cfg_i(u_dut.cfg.cfg),
      .prm_i(u_dut.cfg.prm),
      .coef_valid_i(u_dut.cfg.coef_valid),
      .prot_status_i(u_dut.cfg.prot_status),
      .sched_status_i(u_dut.cfg.sched_status),
      .hyst_status_i(u_dut.cfg.hyst_status),
      .pwm_status_i(u_dut.cfg.pwm_status),
      .cap_trigger_sw_i(u_dut.cfg.cap_trigger_sw),
      .cap_status_i(u_dut.cfg.cap_status),
      .tripped_i(u_dut.trip.tripped),
      .missed_i(u_dut.fault.missed),
      .over_high_i(u_dut.comp.over_high),
      .under_low_i(u_dut.comp.under_low),
      .dead_high_i(u_dut.gate.dead_high),
      .dead_low_i(u_dut.gate.dead_low),
      .job_issue_i(u_dut.job.issue),
      .job_kind_i(u_dut.job.kind),
      .job_axis_i(u_dut.job.axis),
      .job_event_i(u_dut.events.job_event),
      .deadline_i(u_dut.events.deadline),
      .compares_ready_i(u_dut.events.compares_ready),
      .sw_valid_i(u_dut.sw.valid),
      .sw_state_i(u_dut.sw.state),
      .hyst_active_i(u_dut.sw.hyst_active),
      .parked_i(u_dut.pm.parked),
      .cap_read_i(u_dut.cap_bus.read),
      .cap_done_i(u_dut.cap_bus.done),
      .cap_error_i(u_dut.cap_bus.error)
  );

  // cover points of the resolver rows of the test plan
  sid_cover_resolver u_cover_resolver (
      .clk_i(clk),
      .rst_ni(rst_n),
      .axis_enable_i(u_dut.cfg.axis_enable),
      .lend_i(u_dut.cfg.lend),
      .res_source_i(u_dut.cfg.res_source),
      .res_select_i(u_dut.cfg.res_select),
      .res_on_i(u_dut.cfg.res_on),
      .res_apply_i(u_dut.cfg.res_apply),
      .res_state_i(u_dut.cfg.res_state),
      .evt_res_fault_i(u_dut.cfg.evt_res_fault),
      .valid_i(u_dut.res.valid),
      .settled_i(u_dut.res.settled),
      .update_valid_i(u_dut.res.update_valid),
      .update_angle_i(u_dut.res.update_angle),
      .update_speed_i(u_dut.res.update_speed),
      .angle_valid_i(u_dut.res.angle_valid),
      .fault_i(u_dut.res.fault),
      .res_exc_en_i(res_exc_en),
      .prot_status_i(u_dut.cfg.prot_status),
      .parked_i(u_dut.pm.parked),
      .en_filter_i(u_dut.pm.en_filter)
  );

  // cover points of the sensorless rows of the test plan
  sid_cover_sensorless u_cover_sensorless (
      .clk_i(clk),
      .rst_ni(rst_n),
      .axis_enable_i(u_dut.cfg.axis_enable),
      .sensorless_i(u_dut.cfg.sensorless),
      .lend_i(u_dut.cfg.lend),
      .res_source_i(u_dut.cfg.res_source),
      .rearm_i(u_dut.cfg.rearm),
      .prm_i(u_dut.cfg.prm),
      .prm_shadow_i(u_dut.cfg.prm_shadow),
      .sl_cfg_i(u_dut.cfg.sl_cfg),
      .sl_status_i(u_dut.cfg.sl_status),
      .sched_status_i(u_dut.cfg.sched_status),
      .evt_sl_mode_i(u_dut.cfg.evt_sl_mode),
      .evt_sl_lost_i(u_dut.cfg.evt_sl_lost),
      .update_valid_i(u_dut.res.update_valid),
      .update_obs_i(u_dut.res.update_obs),
      .obs_valid_i(u_dut.res.obs_valid),
      .job_issue_i(u_dut.job.issue),
      .job_kind_i(u_dut.job.kind),
      .job_observe_i(u_dut.job.observe),
      .job_restart_i(u_dut.job.restart),
      .job_reseed_i(u_dut.job.reseed),
      .parked_i(u_dut.pm.parked),
      .res_on_i(u_dut.cfg.res_on),
      .res_exc_en_i(res_exc_en),
      .paddr_i(paddr),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .pwdata_i(pwdata),
      .pstrb_i(pstrb),
      .pready_i(pready),
      .pslverr_i(pslverr)
  );

  // per axis: plant, modulators, encoder
  logic [  NUM_CH-1:0] plant_data;
  logic [  NUM_CH-1:0] plant_ret;
  logic [  NUM_CH-1:0] resolver_data;
  logic [  NUM_CH-1:0] resolver_ret;
  logic [NUM_AXES-1:0] lent_pins = '0;

  for (genvar axis = 0; axis < NUM_AXES; axis++) begin : g_axis
    real level [CH_PER_AXIS];
    real angle;

    sid_plant u_plant (
        .clk_i  (clk),
        .gate_i (gate[GATES_PER_AXIS*axis+:GATES_PER_AXIS]),
        .ch0_o  (level[0]),
        .ch1_o  (level[1]),
        .ch2_o  (level[2]),
        .ch3_o  (level[3]),
        .angle_o(angle)
    );

    for (genvar channel = 0; channel < CH_PER_AXIS; channel++) begin : g_channel
      sid_sdm_mod_bfm #(
          .RETURN_ENABLE  (1'b1),
          .LEVEL_FROM_PORT(1'b1)
      ) u_mod (
          .sd_clk_i(sd_clk[CH_PER_AXIS*axis+channel]),
          .level_i(level[channel]),
          .sd_data_o(plant_data[CH_PER_AXIS*axis+channel]),
          .sd_clk_ret_o(plant_ret[CH_PER_AXIS*axis+channel])
      );
    end

    // the channels of a lending axis are wired to its two resolvers
    assign sd_data[CH_PER_AXIS*axis+:CH_PER_AXIS] = lent_pins[axis]
        ? resolver_data[CH_PER_AXIS*axis+:CH_PER_AXIS] : plant_data[CH_PER_AXIS*axis+:CH_PER_AXIS];
    assign sd_ret_channel[CH_PER_AXIS*axis+:CH_PER_AXIS] = lent_pins[axis]
        ? resolver_ret[CH_PER_AXIS*axis+:CH_PER_AXIS] : plant_ret[CH_PER_AXIS*axis+:CH_PER_AXIS];

    // a disabled channel's clock is held low, so the OR is the axis clock
    assign sd_clk_ret[axis] = |sd_ret_channel[CH_PER_AXIS*axis+:CH_PER_AXIS];

    sid_enc_model u_enc (
        .clk_i(clk),
        .angle_i(angle),
        .a_o(enc_a[axis]),
        .b_o(enc_b[axis]),
        .z_o(enc_z[axis]),
        .hall_o(hall[3*axis+:3])
    );
  end

  function automatic real rotor_turns(input int axis);
    case (axis)
      0: return g_axis[0].angle;
      1: return g_axis[1].angle;
      2: return g_axis[2].angle;
      default: return g_axis[3].angle;
    endcase
  endfunction

  // Resolver r sits on the pins of pair r % 2 of axis r / 2 and is turned by the plant of
  // axis resolver_rotor[r]. The angle is taken at the rising edge, before the plant's
  // step is written, so the model reads a settled value at the falling edge.
  int resolver_rotor[NUM_RES];

  initial begin
    for (int r = 0; r < NUM_RES; r++) resolver_rotor[r] = r % NUM_AXES;
  end

  for (genvar r = 0; r < NUM_RES; r++) begin : g_resolver
    real angle = 0.0;

    always @(posedge clk) angle = rotor_turns(resolver_rotor[r]);

    sid_resolver_model u_model (
        .clk_i(clk),
        .exc_i(res_exc),
        .exc_en_i(res_exc_en),
        .angle_i(angle),
        .sd_clk_sin_i(sd_clk[2*r]),
        .sd_clk_cos_i(sd_clk[2*r+1]),
        .sd_data_sin_o(resolver_data[2*r]),
        .sd_data_cos_o(resolver_data[2*r+1]),
        .sd_clk_ret_sin_o(resolver_ret[2*r]),
        .sd_clk_ret_cos_o(resolver_ret[2*r+1])
    );
  end

  // bookkeeping
  string test_name;
  int errors = 0;
  int checks = 0;
  longint cycle = 0;
  longint watchdog_limit = 400_000;

  // The count steps with a nonblocking write, so a process that resumes at the rising edge reads
  // the same value on any simulator.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle + 1 > watchdog_limit) begin
      $error("watchdog: %0d cycles", watchdog_limit);
      errors++;
      finish_test();
    end
  end

  // a failed check is reported at once and fails the test at its end
  function automatic void check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("%t ERROR %s: %s", $realtime, test_name, message);
    end
  endfunction

`ifdef SID_GATE_LEVEL
  // outputs of netlist and RTL, wherever the RTL's are known
  function automatic bit same_where_known(input logic [31:0] rtl_value, input logic [31:0] value);
    for (int i = 0; i < 32; i++) begin
      if (!$isunknown(rtl_value[i]) && value[i] !== rtl_value[i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(negedge clk) begin
    check(same_where_known(rtl_prdata, prdata) && same_where_known(32'(rtl_pready), 32'(pready))
          && same_where_known(32'(rtl_pslverr), 32'(pslverr))
          && same_where_known(32'(rtl_sd_clk), 32'(sd_clk))
          && same_where_known(32'(rtl_gate), 32'(gate)) && same_where_known(32'(rtl_irq), 32'(irq))
          && same_where_known(32'({rtl_res_exc_en, rtl_res_exc}), 32'({res_exc_en, res_exc})),
          $sformatf("netlist outputs differ from the RTL: prdata %h/%h pready %b/%b pslverr %b/%b sd_clk %h/%h gate %h/%h irq %h/%h res_exc %b%b/%b%b",
                    prdata, rtl_prdata, pready, rtl_pready, pslverr, rtl_pslverr, sd_clk, rtl_sd_clk,
                    gate, rtl_gate, irq, rtl_irq, res_exc_en, res_exc, rtl_res_exc_en, rtl_res_exc));
  end
`endif

  function automatic void note(input string message);
    $display("%t %s: %s", $realtime, test_name, message);
  endfunction

  function automatic int total_errors();
    int count;
    count = errors + u_apb.errors + u_apb_check.failures;
    if (u_driver.check_enable) begin
      for (int axis = 0; axis < NUM_AXES; axis++) count += u_driver.violations(axis);
    end
    return count;
  endfunction

  task automatic finish_test();
    int count;
    count = total_errors();
    if (count == 0 && checks > 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      // the verdict goes out before $error, at which Verilator stops
      $display("TEST FAILED %s", test_name);
      $error("%0d errors, %0d checks", count, checks);
    end
    $finish;
  endtask

  // one process owns the APB master and serves the transfers of the tests in order;
  // a request made in the cycle that ends the previous transfer follows it back to back
  typedef struct {
    bit write;
    logic [PADDR_W-1:0] addr;
    logic [31:0] data;
    logic [3:0] strobe;
    logic [2:0] prot;
  } bus_request_t;

  bus_request_t bus_requests[$];
  logic [31:0] bus_results[int];
  logic bus_errors[int];
  int bus_tickets = 0;
  int bus_served = 0;
  int bus_last_wait = 0;
  logic [2:0] bus_prot = 3'b000;
  event bus_push;

  initial begin
    forever begin
      bus_request_t request;
      logic [31:0] rdata;
      logic slverr;
      while (bus_requests.size() == 0) @(bus_push);
      request = bus_requests.pop_front();
      u_apb.prot = request.prot;
      u_apb.transfer(request.write, request.addr, request.data, request.strobe, rdata, slverr);
      bus_results[bus_served] = rdata;
      bus_errors[bus_served] = slverr;
      bus_last_wait = u_apb.last_wait;
      bus_served++;
    end
  end

  task automatic bus_transfer(input bit write, input logic [PADDR_W-1:0] addr,
                              input logic [31:0] data, input logic [3:0] strobe,
                              output logic [31:0] rdata, output logic slverr);
    int ticket;
    ticket = bus_tickets;
    bus_tickets++;
    bus_requests.push_back('{write, addr, data, strobe, bus_prot});
    ->bus_push;

    // Wait on the count alone, not on an expression of the local ticket. Verilator inlines this
    // task at every call and gave each copy of such a wait a trigger of its own, thousands of them
    // evaluated at every step, which made it run top tests fifteen times slower than needed.
    while (bus_served <= ticket) @(bus_served);
    rdata  = bus_results[ticket];
    slverr = bus_errors[ticket];
    bus_results.delete(ticket);
    bus_errors.delete(ticket);
  endtask

  // Background requesters (the job monitor, the drive software of the sensorless tests and the
  // background reader) ask 2 ps past the edge, behind any request that the test makes at the edge.
  // Two processes that resume at one edge push their requests in an order the language leaves
  // open, so a tie could decide the order of the transfers differently on two simulators.
  task automatic bus_background_turn();
    #(2ps);
  endtask

  task automatic bus_read_background(input logic [PADDR_W-1:0] addr, output logic [31:0] data);
    bus_background_turn();
    bus_read(addr, data);
  endtask

  task automatic bus_write_raw(input logic [PADDR_W-1:0] addr, input logic [31:0] data,
                               output logic slverr);
    logic [31:0] unused;
    bus_transfer(1'b1, addr, data, 4'hf, unused, slverr);
  endtask

  task automatic bus_read_raw(input logic [PADDR_W-1:0] addr, output logic [31:0] data,
                              output logic slverr);
    bus_transfer(1'b0, addr, 32'h0, 4'h0, data, slverr);
  endtask

  task automatic bus_write(input logic [PADDR_W-1:0] addr, input logic [31:0] data);
    logic slverr;
    bus_write_raw(addr, data, slverr);
    check(!slverr, $sformatf("write 0x%04h = %08h answered PSLVERR", addr, data));
  endtask

  task automatic bus_read(input logic [PADDR_W-1:0] addr, output logic [31:0] data);
    logic slverr;
    bus_read_raw(addr, data, slverr);
    check(!slverr, $sformatf("read 0x%04h answered PSLVERR", addr));
  endtask

  // register addresses
  function automatic logic [PADDR_W-1:0] axis_addr(input int axis, input logic [9:0] offset);
    return AXIS_BASE + PADDR_W'(axis * AXIS_STRIDE) + PADDR_W'(offset);
  endfunction

  function automatic logic [PADDR_W-1:0] cfg_addr(input int axis, input int word);
    return axis_addr(axis, AX_CFG_BASE + 10'(4 * word));
  endfunction

  function automatic logic [PADDR_W-1:0] shadow_addr(input int axis, input int word);
    return axis_addr(axis, AX_PRM_SHADOW_BASE + 10'(4 * word));
  endfunction

  function automatic logic [PADDR_W-1:0] active_addr(input int axis, input int word);
    return axis_addr(axis, AX_PRM_ACTIVE_BASE + 10'(4 * word));
  endfunction

  function automatic logic [PADDR_W-1:0] status_addr(input int axis, input int word);
    return axis_addr(axis, AX_STATUS_BASE + 10'(4 * word));
  endfunction

  // resets are driven on the clock edge, synchronous like the design's
  task automatic reset_both(input int cycles = 8);
    rst_n   <= 1'b0;
    presetn <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n   <= 1'b1;
    presetn <= 1'b1;
    @(posedge clk);
  endtask

  task automatic wait_cycles(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  event test_start;
  bit   test_found = 1'b0;

  `include "tb_host_tests.svh"
  `include "tb_loop_tests.svh"
  `include "tb_review_tests.svh"

  // each test runs in a process of its own, so that Verilator, which inlines every
  // task, compiles many moderate functions instead of one very large one
  `define SID_TEST(NAME, CALL) \
  initial begin \
    @(test_start); \
    if (test_name == NAME) begin \
      test_found = 1'b1; \
      CALL; \
      finish_test(); \
    end \
  end

  // each of these files registers its own tests
  `include "tb_deadbeat_tests.svh"
  `include "tb_hyst_tests.svh"
  `include "tb_cap_tests.svh"
  `include "tb_corner_tests.svh"
  `include "tb_sched_tests.svh"
  `include "tb_plan_control_tests.svh"
  `include "tb_plan_system_tests.svh"
  `include "tb_soak_tests.svh"
  `include "tb_resolver_tests.svh"
  `include "tb_sensorless_setup.svh"
  `include "tb_sensorless_tests.svh"
  `include "tb_sensorless_model_tests.svh"
  `include "tb_sensorless_system_tests.svh"
  `include "tb_sensorless_async_tests.svh"
  `include "tb_disable_tests.svh"
  `include "tb_index_tests.svh"
  `include "tb_latency_tests.svh"
  `include "tb_step_angle_tests.svh"
  `include "tb_sensorless_hyst_tests.svh"
  `include "tb_park_tests.svh"
  `include "tb_park_soak_tests.svh"
  `include "tb_park_sensorless_tests.svh"

  initial begin
    rst_n   = 1'b0;
    presetn = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "reg_reset";
    void'($value$plusargs("watchdog=%d", watchdog_limit));

    // gate_o is defined from the first reset edge on
    u_driver.check_enable = 1'b0;
    repeat (2) @(posedge clk);
    u_driver.clear();
    u_driver.check_enable = 1'b1;
    reset_both();
    ->test_start;
    @(posedge clk);
    if (!test_found) begin
      check(1'b0, $sformatf("unknown test %s", test_name));
      finish_test();
    end
  end

  `SID_TEST("reg_reset", test_reg_reset())
  `SID_TEST("reg_rw", test_reg_rw())
  `SID_TEST("reg_strobe", test_reg_strobe())
  `SID_TEST("reg_errors", test_reg_errors())
  `SID_TEST("reg_back_to_back", test_reg_back_to_back())
  `SID_TEST("reg_commit", test_reg_commit())
  `SID_TEST("reg_commit_other", test_reg_commit_other())
  `SID_TEST("reg_irq", test_reg_irq())
  `SID_TEST("reset_host_mid", test_reset_host_mid())
  `SID_TEST("reset_core_mid", test_reset_core_mid())
  `SID_TEST("reset_core_short", test_reset_core_short())
  `SID_TEST("random_init", test_random_init())
  `SID_TEST("pi_step", test_pi_step())
  `SID_TEST("four_axis", test_four_axis())
  `SID_TEST("idle_axes_latency", test_idle_axes_latency())
  `SID_TEST("sync_refresh", test_refresh(1'b0))
  `SID_TEST("async_refresh", test_refresh(1'b1))
  `SID_TEST("vlimit_sat", test_vlimit_sat())
  `SID_TEST("gain_commit", test_gain_commit())
  `SID_TEST("duty_limits", test_duty_limits())
  `SID_TEST("osr_period_change", test_osr_period_change())
  `SID_TEST("driver_fault_trip", test_driver_fault_trip())
  `SID_TEST("encoder_fault_trip", test_encoder_fault_trip())
  `SID_TEST("reset_core_running", test_reset_core_running())
  `SID_TEST("reset_host_running", test_reset_host_running())
  `SID_TEST("overcurrent_trip", test_overcurrent_trip())
  `SID_TEST("park_resume", test_park_resume())
  `SID_TEST("angle_stop", test_angle_stop())
  `SID_TEST("core_reset_trip", test_core_reset_trip())
  `SID_TEST("lock_break_commit", test_lock_break_commit())
  `SID_TEST("windup_hold", test_windup_hold())
  `SID_TEST("short_hold", test_short_hold())
  `SID_TEST("async_vertex", test_async_vertex())
  `SID_TEST("soak", test_soak())

  `undef SID_TEST

endmodule
