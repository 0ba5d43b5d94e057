module tb_sdm_bank;
  import sid_pkg::*;
  timeunit 1ns; timeprecision 1ps;

  localparam int CH = CH_PER_AXIS;
  localparam real DATA_DELAY_NS = 4.0;
  localparam real RETURN_DELAY_NS = 3.0;

  // clock and reset
  logic clk_i = 1'b0;
  logic rst_ni;
  always #1.25 clk_i = ~clk_i;

  logic [NUM_AXES-1:0] clk_filter;
  logic [NUM_CH-1:0] sd_clk_o;
  logic [NUM_CH-1:0] sd_data_i;
  logic [NUM_CH-1:0] bfm_return;
  logic [NUM_AXES-1:0] sd_clk_ret_i;
  longint data_count[NUM_CH];
  int return_channel[NUM_AXES];
  real level_port[NUM_CH];
  int force_bit[NUM_CH];
  bit return_on[NUM_CH];
  real return_delay[NUM_CH];
  logic [NUM_AXES-1:0] park_mask = '0;
  logic [NUM_AXES-1:0] filter_off = '0;
  string record_folder;
  bit record_go = 1'b0;
  bit record_stop = 1'b0;

  sid_cfg_if cfg_if ();
  sid_pm_if pm_if ();
  sid_event_if event_if ();
  sid_sample_if sample_if ();
  sid_comp_if comp_if ();
  sid_fault_if fault_if ();
  sid_res_if res_if ();

  // filter domain clock gates, enables high in reset
  for (genvar a = 0; a < NUM_AXES; a++) begin : gen_gate
    sid_clock_gate u_gate (
        .clk_i(clk_i),
        .en_i(pm_if.en_filter[a]),
        .test_en_i(1'b0),
        .clk_o(clk_filter[a])
    );
  end

  sid_sdm_bank u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clk_filter_i(clk_filter),
      .sd_clk_o(sd_clk_o),
      .sd_clk_ret_i(sd_clk_ret_i),
      .sd_data_i(sd_data_i),
      .cfg(cfg_if),
      .pm(pm_if),
      .events(event_if),
      .sample(sample_if),
      .comp(comp_if),
      .fault(fault_if),
      .res(res_if)
  );

  // modulators
  for (genvar i = 0; i < NUM_CH; i++) begin : gen_mod
    sid_sdm_mod_bfm #(
        .DATA_DELAY_NS  (DATA_DELAY_NS),
        .RETURN_DELAY_NS(RETURN_DELAY_NS),
        .RETURN_ENABLE  (1'b1),
        .LEVEL_FROM_PORT(1'b1)
    ) u_bfm (
        .sd_clk_i(sd_clk_o[i]),
        .level_i(level_port[i]),
        .sd_data_o(sd_data_i[i]),
        .sd_clk_ret_o(bfm_return[i])
    );
    assign data_count[i] = longint'(u_bfm.driven_count);

    always @(force_bit[i]) u_bfm.set_force(force_bit[i]);
    always @(return_on[i] or return_delay[i]) u_bfm.set_return(return_on[i], return_delay[i]);

    initial begin
      wait (record_go);
      u_bfm.record_open($sformatf("%s/bits_ch%02d.txt", record_folder, i));
      wait (record_stop);
      u_bfm.record_close();
    end
  end

  always_comb begin
    for (int a = 0; a < NUM_AXES; a++) sd_clk_ret_i[a] = bfm_return[a*CH+return_channel[a]];
  end

  tb_sdm_model u_model (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .sd_clk_o(sd_clk_o),
      .sd_data_i(sd_data_i),
      .sd_clk_ret_i(sd_clk_ret_i),
      .data_count(data_count),
      .cfg(cfg_if),
      .pm(pm_if),
      .events(event_if),
      .sample(sample_if),
      .comp(comp_if),
      .fault(fault_if),
      .res(res_if)
  );

  // power manager stand-in: park per axis from park_mask, which a lending axis ignores, and a
  // lender's filter domain gated by filter_off
  initial begin
    pm_if.en_filter = '1;
    pm_if.parked = 1'b0;
    forever begin
      logic [NUM_AXES-1:0] lent;
      @(posedge clk_i);
      for (int a = 0; a < NUM_AXES; a++)
      lent[a] = cfg_if.lend[a] && cfg_if.ch_enable[a] != '0 && !filter_off[a];
      pm_if.en_filter <= !rst_ni ? '1 : (cfg_if.axis_enable & ~park_mask) | lent;
    end
  end

  // sample events: periodic per axis, plus single pulses from tasks
  int event_period[NUM_AXES];
  int event_count[NUM_AXES];
  logic [NUM_AXES-1:0] event_once;
  initial begin
    event_if.sample_event = '0;
    event_once = '0;
    for (int a = 0; a < NUM_AXES; a++) begin
      event_period[a] = 0;
      event_count[a]  = 0;
    end
    forever begin
      logic [NUM_AXES-1:0] pulse;
      @(posedge clk_i);
      pulse = event_once;
      for (int a = 0; a < NUM_AXES; a++) begin
        if (event_period[a] > 0) begin
          event_count[a]++;
          if (event_count[a] >= event_period[a]) begin
            event_count[a] = 0;
            pulse[a] = 1'b1;
          end
        end
      end
      event_once = '0;
      event_if.sample_event <= pulse;
    end
  end

  // decimation marks: periodic per resolver, plus single pulses from tasks
  int mark_period[NUM_RES];
  int mark_count[NUM_RES];
  logic [NUM_RES-1:0] mark_once;
  initial begin
    res_if.mark = '0;
    mark_once   = '0;
    for (int r = 0; r < NUM_RES; r++) begin
      mark_period[r] = 0;
      mark_count[r]  = 0;
    end
    forever begin
      logic [NUM_RES-1:0] pulse;
      @(posedge clk_i);
      pulse = mark_once;
      for (int r = 0; r < NUM_RES; r++) begin
        if (mark_period[r] > 0) begin
          mark_count[r]++;
          if (mark_count[r] >= mark_period[r]) begin
            mark_count[r] = 0;
            pulse[r] = 1'b1;
          end
        end
      end
      mark_once = '0;
      res_if.mark <= pulse;
    end
  end

  // cycle counter and watchdog
  longint cycle = 0;
  longint watchdog_cycles = 400000;
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle == watchdog_cycles) begin
      $display("watchdog: %0d cycles", cycle);
      finish_test(1'b1);
    end
  end

  string test_name;
  string folder;
  int test_errors = 0;

  task automatic fail(input string text);
    test_errors++;
    $display("%0t cycle %0d: check failed: %s", $time, cycle, text);
  endtask

  // last valid of each kind, no valid in the cycle after a stopped cycle, and no sample valid
  // of a lending axis
  longint sample_valid_cycle[NUM_AXES] = '{default: -1};
  longint comp_valid_cycle[NUM_AXES] = '{default: -1};
  longint res_valid_cycle[NUM_RES] = '{default: -1};
  logic [NUM_AXES-1:0] stopped_before = '1;
  always @(negedge clk_i) begin
    for (int a = 0; a < NUM_AXES; a++) begin
      bit pair_valid;
      pair_valid = res_if.valid[2*a] === 1'b1 || res_if.valid[2*a+1] === 1'b1;
      if (sample_if.valid[a] === 1'b1) sample_valid_cycle[a] = cycle;
      if (comp_if.valid[a] === 1'b1) comp_valid_cycle[a] = cycle;
      for (int p = 0; p < PAIRS_PER_AXIS; p++)
      if (res_if.valid[2*a+p] === 1'b1) res_valid_cycle[2*a+p] = cycle;
      if (stopped_before[a] && (sample_if.valid[a] === 1'b1 || comp_if.valid[a] === 1'b1 ||
                                pair_valid))
        fail($sformatf("axis %0d: valid in the cycle after a stop", a));
      if (cfg_if.lend[a] === 1'b1 && sample_if.valid[a] !== 1'b0)
        fail($sformatf("axis %0d: sample.valid %b while lending", a, sample_if.valid[a]));
      if (cfg_if.lend[a] !== 1'b1 && pair_valid)
        fail($sformatf("axis %0d: res.valid of a pair that is not lent", a));
      stopped_before[a] = !((cfg_if.axis_enable[a] === 1'b1 || cfg_if.lend[a] === 1'b1) &&
                            pm_if.en_filter[a] === 1'b1);
    end
  end

  // configuration access, effective from the next cycle like a host write
  task automatic write_cfg(input int axis, input int word, input sid_word_t value);
    @(posedge clk_i);
    cfg_if.cfg[axis][word] <= value;
  endtask

  task automatic set_filter(input int axis, input int osr, input int order, input int cmp_osr);
    sid_word_t word;
    word = '0;
    word[8:0] = osr[8:0];
    word[17:16] = order[1:0];
    word[29:24] = cmp_osr[5:0];
    write_cfg(axis, 0, word);
  endtask

  task automatic set_delays(input int axis, input int delay);
    sid_word_t word;
    word = '0;
    for (int c = 0; c < CH; c++) word[c*8+:6] = delay[5:0];
    write_cfg(axis, 1, word);
  endtask

  task automatic set_limits(input int axis, input int clk_limit, input int lock_limit,
                            input int stuck_limit);
    write_cfg(axis, 2, {stuck_limit[15:0], lock_limit[7:0], clk_limit[7:0]});
  endtask

  task automatic set_threshold(input int axis, input int channel, input int high, input int low);
    write_cfg(axis, 4 + channel, {low[15:0], high[15:0]});
  endtask

  task automatic set_div(input int value);
    @(posedge clk_i);
    cfg_if.sdm_div <= value[DIV_W-1:0];
  endtask

  task automatic set_lend(input int axis, input bit on);
    @(posedge clk_i);
    cfg_if.lend[axis] <= on;
  endtask

  // RES_SET of resolver r: OSR and a phase delay the bank does not read
  task automatic set_res_osr(input int r, input int osr);
    @(posedge clk_i);
    cfg_if.res_set[r] <= {16'(r * 100 + 7), 7'h0, osr[8:0]};
  endtask

  task automatic set_marks(input int r, input int period, input int phase);
    @(posedge clk_i);
    mark_period[r] = period;
    mark_count[r]  = phase;
  endtask

  task automatic wait_res_valids(input int r, input int count);
    repeat (count) begin
      do @(posedge clk_i); while (res_if.valid[r] !== 1'b1);
    end
  endtask

  task automatic set_axis(input int axis, input bit on);
    @(posedge clk_i);
    cfg_if.axis_enable[axis] <= on;
  endtask

  task automatic set_channels(input int axis, input logic [CH-1:0] mask);
    @(posedge clk_i);
    cfg_if.ch_enable[axis] <= mask;
  endtask

  task automatic set_events(input int axis, input int period, input int phase);
    @(posedge clk_i);
    event_period[axis] = period;
    event_count[axis]  = phase;
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk_i);
  endtask

  task automatic wait_valids(input int axis, input int count);
    repeat (count) begin
      do @(posedge clk_i); while (sample_if.valid[axis] !== 1'b1);
    end
  endtask

  task automatic reset_bank(input int cycles);
    @(posedge clk_i);
    rst_ni <= 1'b0;
    cfg_if.axis_enable <= '0;
    wait_cycles(cycles);
    rst_ni <= 1'b1;
  endtask

  // levels spread over the range, a different one per channel
  task automatic set_levels(input real base);
    for (int i = 0; i < NUM_CH; i++) begin
      real level;
      level = base + 0.11 * i;
      while (level > 0.85) level -= 1.7;
      level_port[i] = level;
    end
  endtask

  // common start: divider, filters, delays, every channel enabled, axes staggered
  task automatic start_all(input int div, input int osr[NUM_AXES], input int period[NUM_AXES],
                           input int order, input int cmp_osr, input int delay);
    set_div(div);
    for (int a = 0; a < NUM_AXES; a++) begin
      set_filter(a, osr[a], order, cmp_osr);
      set_delays(a, delay);
      set_limits(a, 4, 3, 400);
      write_cfg(a, 3, 2000);
      for (int c = 0; c < CH; c++) set_threshold(a, c, 6000, -6000);
    end
    reset_bank(8);
    for (int a = 0; a < NUM_AXES; a++) begin
      set_channels(a, 4'hF);
      set_axis(a, 1'b1);
      set_events(a, period[a], (a * period[a]) / NUM_AXES);
    end
  endtask

  task automatic expect_settled(input int axis, input int minimum);
    if (u_model.settled_count[axis] < minimum)
      fail($sformatf(
           "axis %0d: %0d settled outputs, at least %0d expected",
           axis,
           u_model.settled_count[axis],
           minimum
           ));
  endtask

  task automatic expect_no_loss(input int axis);
    if (u_model.lock_loss_count[axis] != 0)
      fail($sformatf(
           "axis %0d: %0d lock losses in the model, none expected",
           axis,
           u_model.lock_loss_count[axis]
           ));
  endtask

  // tests
  `include "tb_sdm_tests.svh"

  // expected values from lfilter over the recorded bits, compared with what the model and the
  // design gave
  task automatic finish_test(input bit watchdog);
    int total;
    int status;
    record_stop = 1'b1;
    #1;
    u_model.close_requests();
    if (!watchdog) begin
      status = $system($sformatf("python3 dv/sdm/gen_sinc3.py %s", folder));
      if (status != 0) fail($sformatf("gen_sinc3.py ended with %0d", status));
      else u_model.check_expected({folder, "/expected.hex"});
      if (u_model.lfilter_data_checked == 0) fail("no data output was compared with lfilter");
    end
    total = test_errors + u_model.error_total + (watchdog ? 1 : 0);
    for (int k = 0; k < u_model.NUM_KINDS; k++) begin
      if (u_model.errors[k] != 0)
        $display("model: %0d errors of kind %s", u_model.errors[k], u_model.kind_name(k));
    end
    $display(
        "model: %0d errors, %0d data and %0d comparator outputs compared with lfilter, %0d gaps",
        u_model.error_total, u_model.lfilter_data_checked, u_model.lfilter_comp_checked,
        u_model.gap_count);
    $display(
        "model: %0d and %0d channel cycles in the zero windows of data and value, %0d zero data valids, %0d cycles of READY cleared before an output",
        u_model.zero_window_data, u_model.zero_window_value, u_model.zero_valid_data,
        u_model.ready_window_cleared);
    for (int a = 0; a < NUM_AXES; a++)
      $display(
          "axis %0d: %0d valids, %0d settled and %0d unsettled channel outputs, %0d losses, %0d comparator valids",
          a,
          u_model.valid_count[a],
          u_model.settled_count[a],
          u_model.unsettled_count[a],
          u_model.lock_loss_count[a],
          u_model.comp_valid_count[a]
      );
    for (int r = 0; r < NUM_RES; r++)
      if (u_model.res_valid_count[r] != 0 || u_model.res_fault_cycles[r] != 0)
        $display(
            "resolver %0d: %0d valids, %0d settled, %0d with a rail, %0d losses, %0d fault cycles",
            r,
            u_model.res_valid_count[r],
            u_model.res_settled_count[r],
            u_model.res_rail_count[r],
            u_model.res_loss_count[r],
            u_model.res_fault_cycles[r]
        );
    if (total != 0) begin
      $display("TEST FAILED %s", test_name);
      $error("%0d errors", total);
    end else begin
      $display("TEST PASSED %s", test_name);
    end
    $finish;
  endtask

  initial begin
    rst_ni = 1'b0;
    cfg_if.sdm_div = 6'd20;
    cfg_if.axis_enable = '0;
    cfg_if.park_request = 1'b0;
    cfg_if.lend = '0;
    for (int r = 0; r < NUM_RES; r++) cfg_if.res_set[r] = RES_SET_RESET;
    for (int a = 0; a < NUM_AXES; a++) begin
      cfg_if.ch_enable[a] = '0;
      cfg_if.cfg[a] = '0;
      return_channel[a] = 0;
    end
    for (int i = 0; i < NUM_CH; i++) begin
      level_port[i] = 0.0;
      force_bit[i] = -1;
      return_on[i] = 1'b1;
      return_delay[i] = RETURN_DELAY_NS;
    end

    if (!$value$plusargs("test=%s", test_name)) test_name = "osr_min";
    // a folder per simulator, so that both can run one test at once
    if (!$value$plusargs("dir=%s", folder)) begin
`ifdef VERILATOR
      folder = {"build/sdm/verilator_", test_name};
`else
      folder = {"build/sdm/", test_name};
`endif
    end
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    if ($system({"mkdir -p ", folder}) != 0) fail({"cannot make ", folder});
    record_folder = folder;
    u_model.open_requests({folder, "/requests.txt"});
    record_go = 1'b1;
    set_levels(-0.8);

    wait_cycles(2);
    u_model.check_enable = 1'b1;
    run_test(test_name);
    finish_test(1'b0);
  end

endmodule
