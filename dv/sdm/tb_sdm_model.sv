module tb_sdm_model
  import sid_pkg::*;
#(
    parameter int EXPECTED_MAX = 1 << 20
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NUM_CH-1:0] sd_clk_o,
    input logic [NUM_CH-1:0] sd_data_i,
    input logic [NUM_AXES-1:0] sd_clk_ret_i,
    input longint data_count[NUM_CH],
    sid_cfg_if cfg,
    sid_pm_if pm,
    sid_event_if events,
    sid_sample_if sample,
    sid_comp_if comp,
    sid_fault_if fault,
    sid_res_if res
);
  timeunit 1ns; timeprecision 1ps;

  localparam int CH = CH_PER_AXIS;
  localparam int PAIRS = PAIRS_PER_AXIS;
  localparam int GROUPS = NUM_AXES * PAIRS;
  localparam int DATA_BITS = 25;
  localparam int COMP_BITS = 16;
  localparam longint DATA_MASK = (64'd1 << DATA_BITS) - 1;
  localparam longint COMP_MASK = (64'd1 << COMP_BITS) - 1;
  typedef enum int {
    ERR_PIN,
    ERR_SAMPLE_VALID,
    ERR_SAMPLE_DATA,
    ERR_SETTLED,
    ERR_SAMPLE_FAULT,
    ERR_COMP_VALID,
    ERR_COMP_VALUE,
    ERR_COMP_FLAG,
    ERR_FAULT,
    ERR_LOCK_EVENT,
    ERR_LFILTER,
    ERR_ST_SETTLED,
    ERR_ST_ACTIVE,
    ERR_ST_STUCK,
    ERR_ST_READY,
    ERR_ST_RUNNING,
    ERR_ST_LOCKED,
    ERR_ST_FAULT,
    ERR_ST_LOSS,
    ERR_ST_SETTING,
    ERR_ST_DATA,
    ERR_ST_COMP,
    ERR_ST_RESERVED,
    ERR_ST_PAIR,
    ERR_RES_TICK,
    ERR_RES_VALID,
    ERR_RES_DATA,
    ERR_RES_SETTLED,
    ERR_RES_RAIL,
    ERR_RES_FAULT
  } err_kind_e;
  localparam int NUM_KINDS = ERR_RES_FAULT + 1;


  // run control, set by the testbench
  bit check_enable = 1'b0;
  bit trace = 1'b0;
  int trace_channel = -1;
  string folder = ".";
  int request_fd = 0;
  logic [63:0] expected_mem[EXPECTED_MAX];
  int request_count = 0;

  // per request: newest bit, model value, and the design's value when it was seen
  longint request_index[$];
  longint request_model[$];
  longint request_design[int];
  bit request_is_data[$];

  // results
  int errors[NUM_KINDS];
  int error_total = 0;
  longint cycle = 0;
  int valid_count[NUM_AXES];
  int settled_count[NUM_AXES];
  int unsettled_count[NUM_AXES];
  int lfilter_data_checked = 0;
  int lfilter_comp_checked = 0;
  int comp_valid_count[NUM_AXES];
  int lock_loss_count[NUM_AXES];
  int res_valid_count[GROUPS];
  int res_settled_count[GROUPS];
  int res_rail_count[GROUPS];
  int res_loss_count[GROUPS];
  int res_fault_cycles[GROUPS];
  // outputs dropped by a stop in the cycle before their valid
  int dropped_sample_last[NUM_AXES];
  int dropped_comp_last[NUM_AXES];
  int gap_count = 0;
  int zero_window_data = 0;
  int zero_window_value = 0;
  int zero_valid_data = 0;
  int ready_window_cleared = 0;

  // divider and capture
  int div_d;
  int div_k;
  int delay_s[NUM_CH];
  bit gate_g[NUM_CH];
  bit sync_bit1[NUM_CH];
  bit sync_bit2[NUM_CH];
  longint sync_idx1[NUM_CH];
  longint sync_idx2[NUM_CH];
  bit cap_bit[NUM_CH];
  longint cap_idx[NUM_CH];

  // decimation state: group 2a decimates axis a, or pair 0 of it when it lends, and group
  // 2a + 1 decimates pair 1 of a lending axis
  bit started[NUM_AXES];
  longint strobe_num[NUM_AXES];
  bit pending[GROUPS];
  bit first_forced[GROUPS];
  int dec_q[GROUPS];
  int osr_r[GROUPS];
  longint dec_hist[GROUPS][3];
  int loss_run[GROUPS];
  int losses[GROUPS];
  bit locked[GROUPS];

  // comparator axis state
  int cmp_q[NUM_AXES];
  int cmp_order[NUM_AXES];
  int cmp_osr[NUM_AXES];

  // channel filter state
  bit cont[NUM_CH];
  longint integ[NUM_CH][3];
  longint comb[NUM_CH][3];
  longint cinteg[NUM_CH][3];
  longint ccomb[NUM_CH][3];
  longint settle_f[NUM_CH];
  longint clear_strobe_num[NUM_CH];
  longint first_idx[NUM_CH];
  longint last_idx[NUM_CH];
  bit gap[NUM_CH];
  longint cmp_count[NUM_CH];
  longint cmp_first_idx[NUM_CH];
  bit cmp_gap[NUM_CH];

  // detectors
  int stuck_u[NUM_CH];
  bit stuck_seen[NUM_CH];
  bit stuck_prev[NUM_CH];
  int miss_m[NUM_AXES];
  bit ret_s1[NUM_AXES];
  bit ret_s2[NUM_AXES];
  bit ret_s3[NUM_AXES];

  // pending outputs, at most one per group in flight because strobes are 16 cycles apart
  longint sample_due[GROUPS];
  longint sample_out_data[NUM_AXES][CH];
  bit sample_out_settled[NUM_AXES][CH];
  bit sample_out_rail[NUM_AXES][CH];
  int sample_request[NUM_AXES][CH];
  int comp_request[NUM_AXES][CH];
  int sample_out_request[NUM_AXES][CH];
  longint comp_due[NUM_AXES];
  int comp_out_request[NUM_AXES][CH];
  bit comp_shown[NUM_AXES];
  longint comp_out_value[NUM_AXES][CH];
  bit comp_out_ready[NUM_AXES][CH];
  bit comp_out_valid[NUM_AXES];

  // predicted outputs of the next cycle
  bit p_pin[NUM_CH];
  bit p_svalid[NUM_AXES];
  longint p_sdata[NUM_AXES][CH];
  bit p_settled[NUM_AXES][CH];
  bit p_cvalid[NUM_AXES];
  longint p_cvalue[NUM_AXES][CH];
  bit p_over[NUM_AXES][CH];
  bit p_under[NUM_AXES][CH];
  bit p_pos[NUM_AXES][NUM_LEGS];
  bit p_neg[NUM_AXES][NUM_LEGS];
  bit p_stuck[NUM_CH];
  bit p_clk_missing[NUM_AXES];
  bit p_lock_fault[GROUPS];
  bit p_lock_event[NUM_AXES];
  bit p_lent[NUM_AXES];
  bit p_rvalid[GROUPS];
  bit p_rail[NUM_AXES][CH];
  bit p_active[NUM_CH];

  // data and value read zero from a channel's start, and value from a comparator restart,
  // until the next output; an output registered while the channel was inactive shows zero
  bit data_defined[NUM_CH];
  bit value_defined[NUM_CH];

  // status state: reset seen at the last edge, comparator ready per channel
  bit p_reset;
  bit p_ready[NUM_CH];
  bit ready_held[NUM_CH];
  bit sample_out_active[NUM_AXES][CH];

  // field helpers
  function automatic int clamp(input int value, input int low, input int high);
    return value < low ? low : value > high ? high : value;
  endfunction

  function automatic int field_osr(input int axis);
    return clamp(int'(cfg.cfg[axis][0][8:0]), OSR_MIN, OSR_MAX);
  endfunction

  function automatic int field_cmp_order(input int axis);
    int order;
    order = int'(cfg.cfg[axis][0][17:16]);
    return order == 0 ? 1 : order;
  endfunction

  function automatic int field_cmp_osr(input int axis);
    return clamp(int'(cfg.cfg[axis][0][29:24]), COMP_OSR_MIN, COMP_OSR_MAX);
  endfunction

  function automatic int field_delay(input int channel, input int divider);
    int value;
    value = int'(cfg.cfg[channel/CH][1][(channel%CH)*8+:6]);
    return value > divider - 1 ? divider - 1 : value;
  endfunction

  function automatic bit lending(input int axis);
    return cfg.lend[axis] === 1'b1;
  endfunction

  function automatic bit runs(input int axis);
    return (cfg.axis_enable[axis] === 1'b1 || cfg.lend[axis] === 1'b1) && pm.en_filter[axis] === 1'b1;
  endfunction

  function automatic int group_of(input int axis, input int channel);
    return 2 * axis + (lending(axis) && channel >= CH / PAIRS ? 1 : 0);
  endfunction

  function automatic int field_group_osr(input int group);
    int axis = group / PAIRS;
    return lending(axis) ? clamp(int'(cfg.res_set[group][8:0]), OSR_MIN, OSR_MAX) : field_osr(axis);
  endfunction

  function automatic bit group_event(input int group);
    int axis = group / PAIRS;
    if (lending(axis)) return res.mark[group] === 1'b1;
    return group % PAIRS == 0 && events.sample_event[axis] === 1'b1;
  endfunction

  function automatic longint sext(input longint value, input int bits);
    longint masked;
    masked = value & ((64'd1 << bits) - 1);
    return masked[bits-1] ? masked - (64'd1 << bits) : masked;
  endfunction

  function automatic longint power(input int base, input int exponent);
    longint result = 1;
    for (int i = 0; i < exponent; i++) result *= base;
    return result;
  endfunction

  function automatic bit threshold_high(input int axis, input int channel, input longint value);
    return value > longint'($signed(cfg.cfg[axis][4+channel][15:0]));
  endfunction

  function automatic bit threshold_low(input int axis, input int channel, input longint value);
    return value < longint'($signed(cfg.cfg[axis][4+channel][31:16]));
  endfunction

  function automatic string kind_name(input int kind);
    err_kind_e named;
    named = err_kind_e'(kind);
    return named.name();
  endfunction

  task automatic report(input err_kind_e kind, input string text);
    errors[kind]++;
    error_total++;
    if (errors[kind] <= 5) $display("%0t cycle %0d: %s: %s", $time, cycle, kind.name(), text);
  endtask

  // clear helpers
  task automatic clear_data(input int channel);
    for (int j = 0; j < 3; j++) begin
      integ[channel][j] = 0;
      comb[channel][j]  = 0;
    end
  endtask

  task automatic clear_comp(input int channel);
    for (int j = 0; j < 3; j++) begin
      cinteg[channel][j] = 0;
      ccomb[channel][j]  = 0;
    end
    cmp_count[channel] = 0;
    cmp_first_idx[channel] = -1;
    cmp_gap[channel] = 0;
  endtask

  task automatic model_reset();
    div_k = 0;
    div_d = clamp(int'(cfg.sdm_div), DIV_MIN, DIV_MAX);
    for (int i = 0; i < NUM_CH; i++) begin
      delay_s[i] = field_delay(i, div_d);
      gate_g[i] = 0;
      cap_bit[i] = 0;
      cap_idx[i] = -1;
      cont[i] = 0;
      clear_data(i);
      clear_comp(i);
      settle_f[i] = 0;
      clear_strobe_num[i] = 0;
      first_idx[i] = -1;
      last_idx[i] = -1;
      gap[i] = 0;
      stuck_u[i] = 0;
      stuck_seen[i] = 0;
      stuck_prev[i] = 0;
      p_pin[i] = 0;
      p_stuck[i] = 0;
      data_defined[i] = 0;
      value_defined[i] = 0;
      p_active[i] = 0;
      p_ready[i] = 0;
      ready_held[i] = 1;
    end
    p_reset = 1;
    for (int g = 0; g < GROUPS; g++) begin
      pending[g] = 0;
      first_forced[g] = 0;
      dec_q[g] = 0;
      osr_r[g] = OSR_MIN;
      for (int j = 0; j < 3; j++) dec_hist[g][j] = -(64'd1 << 40);
      loss_run[g] = 0;
      losses[g] = 0;
      locked[g] = 0;
      sample_due[g] = -1;
      p_lock_fault[g] = 0;
      p_rvalid[g] = 0;
    end
    for (int a = 0; a < NUM_AXES; a++) begin
      started[a] = 0;
      strobe_num[a] = 0;
      p_lent[a] = 0;
      cmp_q[a] = 0;
      cmp_order[a] = 1;
      cmp_osr[a] = COMP_OSR_MIN;
      miss_m[a] = 0;
      comp_due[a] = -1;
      p_svalid[a] = 0;
      p_cvalid[a] = 0;
      p_clk_missing[a] = 0;
      p_lock_event[a] = 0;
      comp_shown[a] = 0;
      for (int c = 0; c < CH; c++) begin
        sample_request[a][c] = -1;
        comp_request[a][c] = -1;
        p_sdata[a][c] = 0;
        p_settled[a][c] = 0;
        p_rail[a][c] = 0;
        p_cvalue[a][c] = 0;
        p_over[a][c] = 0;
        p_under[a][c] = 0;
      end
      for (int k = 0; k < NUM_LEGS; k++) begin
        p_pos[a][k] = 0;
        p_neg[a][k] = 0;
      end
    end
  endtask

  // decimations for the lfilter check, one line each
  task automatic lfilter_request(input bit is_data, input int channel, input longint index,
                                 input int order, input int osr, input longint start,
                                 input longint value, output int number);
    if (request_fd != 0)
      $fdisplay(
          request_fd,
          "%s %0d %0d %0d %0d %0d",
          is_data ? "S" : "C",
          channel,
          index,
          order,
          osr,
          start
      );
    request_index.push_back(index);
    request_model.push_back(value);
    request_is_data.push_back(is_data);
    number = request_count;
    request_count++;
  endtask

  // compares the model and the design with the values from lfilter
  task automatic check_expected(input string path);
    logic [63:0] word;
    if (request_count > EXPECTED_MAX) begin
      report(ERR_LFILTER, $sformatf("%0d requests, room for %0d", request_count, EXPECTED_MAX));
      return;
    end
    for (int k = 0; k < request_count; k++) expected_mem[k] = 'x;
    $readmemh(path, expected_mem);
    for (int k = 0; k < request_count; k++) begin
      longint expected;
      word = expected_mem[k];
      if ($isunknown(word)) begin
        report(ERR_LFILTER, $sformatf("no expected value for request %0d", k));
        return;
      end
      expected = longint'($signed(word[31:0]));
      if (longint'(word[63:32]) != (request_index[k] & 64'hFFFF_FFFF))
        report(ERR_LFILTER, $sformatf(
               "request %0d: bit %0d, file has %0d", k, request_index[k], word[63:32]));
      if (request_model[k] != expected)
        report(ERR_LFILTER, $sformatf(
               "request %0d (%s): model %0d, lfilter %0d",
               k,
               request_is_data[k] ? "data" : "comparator",
               request_model[k],
               expected
               ));
      if (request_design.exists(k)) begin
        if (request_is_data[k]) lfilter_data_checked++;
        else lfilter_comp_checked++;
        if (request_design[k] != expected)
          report(ERR_LFILTER, $sformatf(
                 "request %0d (%s): design %0d, lfilter %0d",
                 k,
                 request_is_data[k] ? "data" : "comparator",
                 request_design[k],
                 expected
                 ));
      end
    end
  endtask

  // one comparison per output
  task automatic compare_outputs();
    for (int i = 0; i < NUM_CH; i++) begin
      if (sd_clk_o[i] !== p_pin[i])
        report(ERR_PIN, $sformatf("sd_clk_o[%0d] is %b, expected %b", i, sd_clk_o[i], p_pin[i]));
    end
    for (int a = 0; a < NUM_AXES; a++) begin
      if (sample.valid[a] !== p_svalid[a])
        report(ERR_SAMPLE_VALID, $sformatf(
               "sample.valid[%0d] is %b, expected %b", a, sample.valid[a], p_svalid[a]));
      if (comp.valid[a] !== p_cvalid[a])
        report(ERR_COMP_VALID, $sformatf(
               "comp.valid[%0d] is %b, expected %b", a, comp.valid[a], p_cvalid[a]));
      // the detectors of a lending axis report to its resolvers only
      if (fault.clk_missing[a] !== (p_clk_missing[a] && !p_lent[a]))
        report(ERR_FAULT, $sformatf(
               "fault.clk_missing[%0d] is %b, expected %b (lent %b)",
               a,
               fault.clk_missing[a],
               p_clk_missing[a],
               p_lent[a]
               ));
      if (fault.lock_fault[a] !== (p_lock_fault[2*a] && !p_lent[a]))
        report(ERR_FAULT, $sformatf(
               "fault.lock_fault[%0d] is %b, expected %b (lent %b)",
               a,
               fault.lock_fault[a],
               p_lock_fault[2*a],
               p_lent[a]
               ));
      if (fault.stuck[a] !== ((p_stuck[a*CH] | p_stuck[a*CH+1] | p_stuck[a*CH+2] | p_stuck[a*CH+3])
                              && !p_lent[a]))
        report(ERR_FAULT, $sformatf(
               "fault.stuck[%0d] is %b, expected stuck flags %b%b%b%b (lent %b)",
               a,
               fault.stuck[a],
               p_stuck[a*CH+3],
               p_stuck[a*CH+2],
               p_stuck[a*CH+1],
               p_stuck[a*CH],
               p_lent[a]
               ));
      if (cfg.evt_lock_lost[a] !== p_lock_event[a])
        report(ERR_LOCK_EVENT, $sformatf(
               "evt_lock_lost[%0d] is %b, expected %b", a, cfg.evt_lock_lost[a], p_lock_event[a]));
      for (int c = 0; c < CH; c++) begin
        bit active_now;
        longint data_now;
        longint value_now;
        active_now = runs(a) && cfg.ch_enable[a][c] && gate_g[a*CH+c];
        data_now   = active_now && data_defined[a*CH+c] ? p_sdata[a][c] : 0;
        value_now  = active_now && value_defined[a*CH+c] ? p_cvalue[a][c] : 0;
        if ((sext(
                longint'(sample.data[a][c]), DATA_BITS
            ) !== data_now || $isunknown(
                sample.data[a][c]
            )))
          report(ERR_SAMPLE_DATA, $sformatf(
                 "sample.data[%0d][%0d] is %0d, expected %0d",
                 a,
                 c,
                 $signed(
                     sample.data[a][c]
                 ),
                 data_now
                 ));
        if (sample.settled[a][c] !== p_settled[a][c])
          report(ERR_SETTLED, $sformatf(
                 "sample.settled[%0d][%0d] is %b, expected %b",
                 a,
                 c,
                 sample.settled[a][c],
                 p_settled[a][c]
                 ));
        if (sample.fault[a][c] !== (p_stuck[a*CH+c] | p_clk_missing[a]))
          report(ERR_SAMPLE_FAULT, $sformatf(
                 "sample.fault[%0d][%0d] is %b, expected %b",
                 a,
                 c,
                 sample.fault[a][c],
                 p_stuck[a*CH+c] | p_clk_missing[a]
                 ));
        if ((sext(
                longint'(comp.value[a][c]), COMP_BITS
            ) !== value_now || $isunknown(
                comp.value[a][c]
            )))
          report(ERR_COMP_VALUE, $sformatf(
                 "comp.value[%0d][%0d] is %0d, expected %0d",
                 a,
                 c,
                 $signed(
                     comp.value[a][c]
                 ),
                 value_now
                 ));
        if (comp.over_high[a][c] !== p_over[a][c] || comp.under_low[a][c] !== p_under[a][c])
          report(ERR_COMP_FLAG, $sformatf(
                 "comp high/low [%0d][%0d] are %b%b, expected %b%b",
                 a,
                 c,
                 comp.over_high[a][c],
                 comp.under_low[a][c],
                 p_over[a][c],
                 p_under[a][c]
                 ));
      end
      for (int k = 0; k < NUM_LEGS; k++) begin
        if (comp.current_pos[a][k] !== p_pos[a][k] || comp.current_neg[a][k] !== p_neg[a][k])
          report(ERR_COMP_FLAG, $sformatf(
                 "current pos/neg [%0d][%0d] are %b%b, expected %b%b",
                 a,
                 k,
                 comp.current_pos[a][k],
                 comp.current_neg[a][k],
                 p_pos[a][k],
                 p_neg[a][k]
                 ));
      end
      if (sample.valid[a] === 1'b1 && p_svalid[a]) begin
        valid_count[a]++;
        if (trace)
          $display(
              "cycle %0d: axis %0d valid, settled %b, data %0d %0d %0d %0d",
              cycle,
              a,
              sample.settled[a],
              $signed(
                  sample.data[a][0]
              ),
              $signed(
                  sample.data[a][1]
              ),
              $signed(
                  sample.data[a][2]
              ),
              $signed(
                  sample.data[a][3]
              )
          );
        for (int c = 0; c < CH; c++) begin
          if (p_settled[a][c]) settled_count[a]++;
          else if (p_active[a*CH+c]) unsettled_count[a]++;
          if (sample_request[a][c] >= 0 && runs(
                  a
              ) && cfg.ch_enable[a][c] && gate_g[a*CH+c] && data_defined[a*CH+c])
            request_design[sample_request[a][c]] = sext(longint'(sample.data[a][c]), DATA_BITS);
        end
      end
      if (comp.valid[a] === 1'b1 && p_cvalid[a]) comp_valid_count[a]++;
      if (comp_shown[a]) begin
        for (int c = 0; c < CH; c++) begin
          if (comp_request[a][c] >= 0 && runs(
                  a
              ) && cfg.ch_enable[a][c] && gate_g[a*CH+c] && value_defined[a*CH+c])
            request_design[comp_request[a][c]] = sext(longint'(comp.value[a][c]), COMP_BITS);
        end
      end
      if (trace && (comp.valid[a] === 1'b1 || p_cvalid[a]))
        $display(
            "cycle %0d: axis %0d comparator valid %b/%b, value %0d %0d %0d %0d",
            cycle,
            a,
            comp.valid[a],
            p_cvalid[a],
            $signed(
                comp.value[a][0]
            ),
            $signed(
                comp.value[a][1]
            ),
            $signed(
                comp.value[a][2]
            ),
            $signed(
                comp.value[a][3]
            )
        );
    end
  endtask

  // resolver interface of the pairs, every cycle
  task automatic compare_res();
    if (res.tick !== (div_k == 0) || res.div !== DIV_W'(div_d))
      report(ERR_RES_TICK, $sformatf(
             "res.tick %b, res.div %0d, expected K %0d of D %0d", res.tick, res.div, div_k, div_d));
    for (int g = 0; g < GROUPS; g++) begin
      int a = g / PAIRS;
      int sine = (g % PAIRS) * 2;
      bit active_now[2];
      longint expected[2];
      longint seen[2];
      bit rail_now[2];
      bit fault_now;
      for (int k = 0; k < 2; k++) begin
        int c = sine + k;
        active_now[k] = runs(a) && cfg.ch_enable[a][c] && gate_g[a*CH+c];
        expected[k]   = active_now[k] && data_defined[a*CH+c] ? p_sdata[a][c] : 0;
        rail_now[k]   = active_now[k] && data_defined[a*CH+c] && p_rail[a][c];
      end
      seen[0] = sext(longint'(res.data_sin[g]), DATA_BITS);
      seen[1] = sext(longint'(res.data_cos[g]), DATA_BITS);
      fault_now = p_lent[a] && (p_stuck[a*CH+sine] || p_stuck[a*CH+sine+1] || p_clk_missing[a] ||
          p_lock_fault[g]);
      if (res.valid[g] !== p_rvalid[g])
        report(ERR_RES_VALID, $sformatf(
               "res.valid[%0d] is %b, expected %b", g, res.valid[g], p_rvalid[g]));
      if ($isunknown(
              res.data_sin[g]
          ) || $isunknown(
              res.data_cos[g]
          ) || seen[0] != expected[0] || seen[1] != expected[1])
        report(ERR_RES_DATA, $sformatf(
               "res data [%0d] are %0d %0d, expected %0d %0d",
               g,
               seen[0],
               seen[1],
               expected[0],
               expected[1]
               ));
      if (res.settled[g] !== (p_settled[a][sine] && p_settled[a][sine+1]))
        report(ERR_RES_SETTLED, $sformatf(
               "res.settled[%0d] is %b, expected %b%b",
               g,
               res.settled[g],
               p_settled[a][sine+1],
               p_settled[a][sine]
               ));
      if (res.rail[g] !== {rail_now[1], rail_now[0]})
        report(ERR_RES_RAIL, $sformatf(
               "res.rail[%0d] is %b, expected %b%b", g, res.rail[g], rail_now[1], rail_now[0]));
      if (res.channel_fault[g] !== fault_now)
        report(ERR_RES_FAULT, $sformatf(
               "res.channel_fault[%0d] is %b, expected %b (lent %b, stuck %b%b, clock %b, lock %b)",
               g,
               res.channel_fault[g],
               fault_now,
               p_lent[a],
               p_stuck[a*CH+sine+1],
               p_stuck[a*CH+sine],
               p_clk_missing[a],
               p_lock_fault[g]
               ));
      if (fault_now) res_fault_cycles[g]++;
      if (res.valid[g] === 1'b1 && p_rvalid[g]) begin
        res_valid_count[g]++;
        if (res.settled[g] === 1'b1) res_settled_count[g]++;
        if (res.rail[g] !== 2'b00) res_rail_count[g]++;
        if (trace)
          $display(
              "cycle %0d: resolver %0d valid, settled %b, rail %b, data %0d %0d",
              cycle,
              g,
              res.settled[g],
              res.rail[g],
              seen[0],
              seen[1]
          );
        for (int k = 0; k < 2; k++) begin
          int c = sine + k;
          if (sample_request[a][c] >= 0 && active_now[k] && data_defined[a*CH+c])
            request_design[sample_request[a][c]] = seen[k];
        end
      end
    end
  endtask

  // status words, every cycle
  task automatic compare_status(input int a);
    sid_word_t state;
    sid_word_t setting;
    sid_word_t expected_setting;
    sid_word_t expected_pair;
    bit running_now;
    state = cfg.sdm_status[a][0];
    setting = cfg.sdm_status[a][1];

    // every bit is zero from the cycle after the first reset edge
    running_now = (rst_ni || !p_reset) && runs(a);
    for (int w = 0; w < ST_SDM_WORDS; w++) begin
      if ($isunknown(cfg.sdm_status[a][w]))
        report(ERR_ST_RESERVED, $sformatf(
               "axis %0d status word %0d is %h", a, w, cfg.sdm_status[a][w]));
    end
    for (int c = 0; c < CH; c++) begin
      int i = a * CH + c;
      bit active_now;
      longint data_now;
      longint value_now;
      active_now = running_now && cfg.ch_enable[a][c] && gate_g[i];
      data_now   = active_now && data_defined[i] ? p_sdata[a][c] : 0;
      value_now  = active_now && value_defined[i] ? p_cvalue[a][c] : 0;
      if (active_now && !data_defined[i]) zero_window_data++;
      if (active_now && !value_defined[i]) zero_window_value++;
      if (!ready_held[i] && p_ready[i] && state[12+c] === 1'b0) ready_window_cleared++;
      if (state[c] !== p_settled[a][c])
        report(ERR_ST_SETTLED, $sformatf(
               "axis %0d SETTLED[%0d] is %b, expected %b", a, c, state[c], p_settled[a][c]));
      if (state[4+c] !== active_now)
        report(ERR_ST_ACTIVE, $sformatf(
               "axis %0d ACTIVE[%0d] is %b, expected %b", a, c, state[4+c], active_now));
      if (state[8+c] !== p_stuck[i])
        report(ERR_ST_STUCK, $sformatf(
               "axis %0d STUCK[%0d] is %b, expected %b", a, c, state[8+c], p_stuck[i]));
      if (state[12+c] !== p_ready[i] && (ready_held[i] || state[12+c] !== 1'b0))
        report(ERR_ST_READY, $sformatf(
               "axis %0d READY[%0d] is %b, expected %b%s",
               a,
               c,
               state[12+c],
               p_ready[i],
               ready_held[i] ? "" : " or 0"
               ));
      if (sext(
              longint'(cfg.sdm_status[a][4+c]), 32
          ) !== data_now || sext(
              longint'(cfg.sdm_status[a][4+c]), 32
          ) !== sext(
              longint'(sample.data[a][c]), DATA_BITS
          ))
        report(ERR_ST_DATA, $sformatf(
               "axis %0d SDM_DATA %0d is %0d, expected %0d, sample.data %0d",
               a,
               c,
               $signed(
                   cfg.sdm_status[a][4+c]
               ),
               data_now,
               $signed(
                   sample.data[a][c]
               )
               ));
      if (sext(longint'(cfg.sdm_status[a][8+c]), 32) !== value_now)
        report(ERR_ST_COMP, $sformatf(
               "axis %0d SDM_COMP %0d is %0d, expected %0d",
               a,
               c,
               $signed(
                   cfg.sdm_status[a][8+c]
               ),
               value_now
               ));
    end
    if (state[16] !== running_now)
      report(ERR_ST_RUNNING, $sformatf(
             "axis %0d RUNNING is %b, expected %b", a, state[16], running_now));
    if (state[17] !== locked[2*a])
      report(ERR_ST_LOCKED, $sformatf(
             "axis %0d LOCKED is %b, expected %b", a, state[17], locked[2*a]));
    if (state[18] !== p_lock_fault[2*a] || state[19] !== p_clk_missing[a])
      report(ERR_ST_FAULT, $sformatf(
             "axis %0d LOCK_FAULT, CLK_MISSING are %b%b, expected %b%b",
             a,
             state[18],
             state[19],
             p_lock_fault[2*a],
             p_clk_missing[a]
             ));
    if (state[31:24] !== 8'(loss_run[2*a]) || cfg.sdm_status[a][2] !== {lending(
            a
        ) ? 16'(losses[2*a+1]) : 16'h0, 16'(losses[2*a])})
      report(ERR_ST_LOSS, $sformatf(
             "axis %0d LOSS_RUN %0d, SDM_LOSSES %h, expected %0d, %0d and %0d",
             a,
             state[31:24],
             cfg.sdm_status[a][2],
             loss_run[2*a],
             losses[2*a],
             lending(
                 a
             ) ? losses[2*a+1] : 0
             ));
    expected_pair = '0;
    if (lending(a)) begin
      expected_pair[8:0] = osr_r[2*a+1][8:0];
      expected_pair[17] = locked[2*a+1];
      expected_pair[18] = p_lock_fault[2*a+1];
      expected_pair[31:24] = 8'(loss_run[2*a+1]);
    end
    if (cfg.sdm_status[a][3] !== expected_pair)
      report(ERR_ST_PAIR, $sformatf(
             "axis %0d SDM_PAIR is %h, expected %h", a, cfg.sdm_status[a][3], expected_pair));
    expected_setting = '0;
    expected_setting[8:0] = osr_r[2*a][8:0];
    expected_setting[13:12] = cmp_order[a][1:0];
    expected_setting[21:16] = cmp_osr[a][5:0];
    expected_setting[29:24] = div_d[5:0];
    if (setting !== expected_setting)
      report(ERR_ST_SETTING, $sformatf(
             "axis %0d SDM_SETTING is %h, expected %h (osr %0d order %0d cmp %0d div %0d)",
             a,
             setting,
             expected_setting,
             osr_r[2*a],
             cmp_order[a],
             cmp_osr[a],
             div_d
             ));
    if (state[23:20] !== '0)
      report(ERR_ST_RESERVED, $sformatf("axis %0d reserved status bits: state %h", a, state));
    for (int w = 12; w < 16; w++) begin
      if (cfg.sdm_status[a][w] !== '0)
        report(ERR_ST_RESERVED, $sformatf(
               "axis %0d status word %0d is %h", a, w, cfg.sdm_status[a][w]));
    end
  endtask

  // one strobe of a running axis
  task automatic axis_strobe(input int a, input bit active[NUM_CH]);
    bit cmp_restart;
    bit cmp_decimate;
    bit clear_now[CH];
    longint raw;
    longint value;
    longint sample_idx;

    if (!started[a]) begin
      started[a] = 1;
      cmp_q[a] = 0;
      cmp_order[a] = field_cmp_order(a);
      cmp_osr[a] = field_cmp_osr(a);
      strobe_num[a] = 0;
      for (int g = 2 * a; g < 2 * a + PAIRS; g++) begin
        if (g % PAIRS != 0 && !lending(a)) continue;
        dec_q[g] = 0;
        osr_r[g] = field_group_osr(g);
        pending[g] = pending[g] | group_event(g);
        first_forced[g] = 1;
        losses[g] = 0;
        for (int j = 0; j < 3; j++) dec_hist[g][j] = -(64'd1 << 40);
      end
      for (int c = 0; c < CH; c++) begin
        int i = a * CH + c;
        clear_data(i);
        clear_comp(i);
        settle_f[i] = 0;
        clear_strobe_num[i] = 0;
        first_idx[i] = -1;
        last_idx[i] = -1;
        gap[i] = 0;
        cont[i] = active[i];
      end
      return;
    end

    strobe_num[a]++;

    // channel input
    for (int c = 0; c < CH; c++) begin
      int i = a * CH + c;
      clear_now[c] = active[i] && !cont[i];
      if (clear_now[c]) begin
        clear_data(i);
        clear_comp(i);
        settle_f[i] = 0;
        clear_strobe_num[i] = strobe_num[a];
        first_idx[i] = -1;
        last_idx[i] = -1;
        gap[i] = 0;
      end else if (active[i]) begin
        sample_idx = cap_idx[i];
        if (first_idx[i] < 0) first_idx[i] = sample_idx;
        else if (sample_idx != last_idx[i] + 1) begin
          if (!gap[i]) gap_count++;
          gap[i] = 1;
        end
        last_idx[i] = sample_idx;
        integ[i][0] = (integ[i][0] + cap_bit[i]) & DATA_MASK;
        integ[i][1] = (integ[i][1] + integ[i][0]) & DATA_MASK;
        integ[i][2] = (integ[i][2] + integ[i][1]) & DATA_MASK;
        settle_f[i]++;
      end
    end

    // comparator filter
    cmp_restart  = field_cmp_order(a) != cmp_order[a] || field_cmp_osr(a) != cmp_osr[a];
    cmp_decimate = 0;
    if (cmp_restart) begin
      cmp_order[a] = field_cmp_order(a);
      cmp_osr[a] = field_cmp_osr(a);
      cmp_q[a] = 0;
      for (int c = 0; c < CH; c++) clear_comp(a * CH + c);
    end else begin
      for (int c = 0; c < CH; c++) begin
        int i = a * CH + c;
        if (active[i] && !clear_now[c]) begin
          if (cmp_first_idx[i] < 0) cmp_first_idx[i] = cap_idx[i];
          else if (gap[i]) cmp_gap[i] = 1;
          cinteg[i][0] = (cinteg[i][0] + cap_bit[i]) & COMP_MASK;
          for (int j = 1; j < cmp_order[a]; j++)
          cinteg[i][j] = (cinteg[i][j] + cinteg[i][j-1]) & COMP_MASK;
          cmp_count[i]++;
        end
      end
      cmp_q[a]++;
      cmp_decimate = cmp_q[a] == cmp_osr[a];
    end
    if (cmp_decimate) begin
      cmp_q[a] = 0;
      comp_due[a] = cycle + 7;
      comp_out_valid[a] = 0;
      for (int c = 0; c < CH; c++) begin
        int i = a * CH + c;
        if (active[i]) comp_out_valid[a] = 1;
      end
      for (int c = 0; c < CH; c++) begin
        int i = a * CH + c;
        comp_out_ready[a][c]   = 0;
        comp_out_value[a][c]   = 0;
        comp_out_request[a][c] = -1;
        if (!active[i]) continue;
        if (clear_now[c]) begin
          raw = 0;
        end else begin
          longint stage;
          longint previous;
          stage = cinteg[i][cmp_order[a]-1];
          for (int j = 0; j < cmp_order[a]; j++) begin
            previous = ccomb[i][j];
            ccomb[i][j] = stage;
            stage = (stage - previous) & COMP_MASK;
          end
          raw = stage;
        end
        value = sext(raw - power(cmp_osr[a], cmp_order[a]) / 2, COMP_BITS);
        comp_out_value[a][c] = value;
        comp_out_ready[a][c] = cmp_count[i] >= cmp_order[a] * cmp_osr[a];
        if (!comp_out_ready[a][c]) comp_out_valid[a] = 0;
        if (!clear_now[c] && !cmp_gap[i] && cmp_first_idx[i] >= 0)
          lfilter_request(0, i, cap_idx[i], cmp_order[a], cmp_osr[a], cmp_first_idx[i], value,
                          comp_out_request[a][c]);
      end
    end

    // data decimation of each group
    for (int g = 2 * a; g < 2 * a + PAIRS; g++) begin
      bit forced;
      bit boundary;
      bit restart;
      int new_osr;
      if (g % PAIRS != 0 && !lending(a)) continue;
      dec_q[g]++;
      boundary = dec_q[g] == osr_r[g];
      forced   = pending[g] | group_event(g);
      if (!(boundary || forced)) continue;
      dec_q[g] = 0;
      pending[g] = 0;
      restart = forced && !boundary;
      for (int c = 0; c < CH; c++) begin
        int i = a * CH + c;
        bit regular;
        longint clear_at;
        if (group_of(a, c) != g) continue;
        raw = 0;
        if (active[i] && !clear_now[c]) begin
          longint stage;
          longint previous;
          stage = integ[i][2];
          for (int j = 0; j < 3; j++) begin
            previous = comb[i][j];
            comb[i][j] = stage;
            stage = (stage - previous) & DATA_MASK;
          end
          raw = stage;
        end
        value = sext(raw - power(osr_r[g], 3) / 2, DATA_BITS);
        if (forced) begin
          sample_out_data[a][c] = active[i] ? value : 0;
          sample_out_settled[a][c] = active[i] && boundary && settle_f[i] >= 3 * osr_r[g];
          sample_out_rail[a][c] = active[i] && (raw == 0 || raw == power(osr_r[g], 3));
          sample_out_active[a][c] = active[i];
          sample_out_request[a][c] = -1;

          // lfilter applies when every comb point since the clear is a whole R back
          regular = active[i] && !clear_now[c] && !gap[i] && first_idx[i] >= 0;
          clear_at = clear_strobe_num[i];
          for (int j = 1; j <= 3; j++) begin
            longint ideal = strobe_num[a] - longint'(j) * longint'(osr_r[g]);
            if (!(dec_hist[g][j-1] == ideal || (dec_hist[g][j-1] <= clear_at && ideal <= clear_at)))
              regular = 0;
          end
          if (regular) begin
            lfilter_request(1, i, cap_idx[i], 3, osr_r[g], first_idx[i], value,
                            sample_out_request[a][c]);
          end
        end
      end
      dec_hist[g][2] = dec_hist[g][1];
      dec_hist[g][1] = dec_hist[g][0];
      dec_hist[g][0] = strobe_num[a];

      if (forced) begin
        sample_due[g] = cycle + 7;
        if (boundary) begin
          loss_run[g] = 0;
          locked[g]   = 1;
        end else begin
          locked[g] = 0;
          if (!first_forced[g]) begin
            p_lock_event[a] = 1;
            if (lending(a)) res_loss_count[g]++;
            else lock_loss_count[a]++;
            if (loss_run[g] < 255) loss_run[g]++;
            if (losses[g] < 65535) losses[g]++;
          end
        end
        first_forced[g] = 0;
      end

      // settling restart and osr change
      new_osr = field_group_osr(g);
      if (restart || new_osr != osr_r[g]) begin
        for (int c = 0; c < CH; c++) if (group_of(a, c) == g) settle_f[a*CH+c] = 0;
      end
      osr_r[g] = new_osr;
    end
    for (int c = 0; c < CH; c++) cont[a*CH+c] = active[a*CH+c];
  endtask

  // comparator outputs registered at the end of cycle T + 6
  task automatic comp_output(input int a, input bit active[NUM_CH]);
    p_cvalid[a]   = comp_out_valid[a];
    comp_shown[a] = 1;
    for (int c = 0; c < CH; c++) begin
      bit ready = comp_out_ready[a][c];
      longint value = comp_out_value[a][c];
      comp_request[a][c] = comp_out_request[a][c];
      p_ready[a*CH+c] = ready;
      ready_held[a*CH+c] = 1;
      if (active[a*CH+c]) begin
        p_cvalue[a][c] = value;
        value_defined[a*CH+c] = 1;
      end
      p_over[a][c]  = ready && threshold_high(a, c, value);
      p_under[a][c] = ready && threshold_low(a, c, value);
      if (c < NUM_LEGS) begin
        longint band = longint'(cfg.cfg[a][3][14:0]);
        p_pos[a][c] = ready && value > band;
        p_neg[a][c] = ready && value < -band;
      end
    end
  endtask

  // one clock cycle
  task automatic step();
    bit active[NUM_CH];
    bit running[NUM_AXES];
    bit enable_e[NUM_CH];
    bit any_active[NUM_AXES];
    bit tick;
    int half;
    bit cmp_restarted[NUM_AXES];

    if (!rst_ni) begin
      model_reset();
      return;
    end
    p_reset = 0;

    tick = div_k == 0;
    half = div_d / 2;
    for (int g = 0; g < GROUPS; g++) p_rvalid[g] = 0;
    for (int a = 0; a < NUM_AXES; a++) begin
      running[a] = runs(a);
      p_lent[a] = lending(a);
      any_active[a] = 0;
      p_lock_event[a] = 0;
      p_svalid[a] = 0;
      p_cvalid[a] = 0;
      comp_shown[a] = 0;
    end
    for (int i = 0; i < NUM_CH; i++) begin
      int a = i / CH;
      enable_e[i] = runs(a) && cfg.ch_enable[a][i%CH];
      active[i]   = enable_e[i] && gate_g[i];
      if (active[i]) any_active[a] = 1;
    end

    // strobes and events
    for (int a = 0; a < NUM_AXES; a++) begin
      cmp_restarted[a] = 0;
      // the second group runs only while the axis lends
      for (int g = 2 * a; g < 2 * a + PAIRS; g++) begin
        if (!running[a] || (g % PAIRS != 0 && !lending(a))) begin
          pending[g]  = 0;
          loss_run[g] = 0;
          locked[g]   = 0;
          if (g % PAIRS == 0 && !lending(a) && sample_due[g] == cycle + 1) dropped_sample_last[a]++;
          sample_due[g] = -1;
        end
      end
      if (!running[a]) begin
        started[a] = 0;
        if (comp_due[a] == cycle + 1) dropped_comp_last[a]++;
        comp_due[a] = -1;
      end else if (tick) begin
        int order_before = cmp_order[a];
        int osr_before = cmp_osr[a];
        bit was_started = started[a];
        axis_strobe(a, active);
        cmp_restarted[a] = was_started && (order_before != cmp_order[a] || osr_before != cmp_osr[a]);
      end else begin
        for (int g = 2 * a; g < 2 * a + PAIRS; g++) pending[g] = pending[g] | group_event(g);
      end
    end
    for (int i = 0; i < NUM_CH; i++) if (!active[i]) cont[i] = 0;

    // capture, after the strobe has taken the previous bit
    for (int i = 0; i < NUM_CH; i++) begin
      if (div_k == delay_s[i]) begin
        cap_bit[i] = sync_bit2[i];
        cap_idx[i] = sync_idx2[i];
        if (active[i]) begin
          if (!stuck_seen[i] || cap_bit[i] != stuck_prev[i]) stuck_u[i] = 0;
          else if (stuck_u[i] < 65535) stuck_u[i]++;
          stuck_prev[i] = cap_bit[i];
          stuck_seen[i] = 1;
        end
      end
      if (!active[i]) begin
        stuck_u[i] = 0;
        stuck_seen[i] = 0;
      end
      p_stuck[i] = active[i] && cfg.cfg[i/CH][2][31:16] != 0 &&
          stuck_u[i] >= int'(cfg.cfg[i/CH][2][31:16]);
    end

    // missing clock
    for (int a = 0; a < NUM_AXES; a++) begin
      bit seen = !ret_s3[a] && ret_s2[a];
      int limit = int'(cfg.cfg[a][2][7:0]);
      if (seen || !any_active[a]) miss_m[a] = 0;
      else if (tick && miss_m[a] < 255) miss_m[a]++;
      p_clk_missing[a] = any_active[a] && limit != 0 && miss_m[a] > limit;
      for (int g = 2 * a; g < 2 * a + PAIRS; g++)
      p_lock_fault[g] = cfg.cfg[a][2][15:8] != 0 && loss_run[g] >= int'(cfg.cfg[a][2][15:8]);
    end

    // sample and comparator outputs
    for (int a = 0; a < NUM_AXES; a++) begin
      for (int g = 2 * a; g < 2 * a + PAIRS; g++) begin
        if (sample_due[g] != cycle + 1) continue;
        if (lending(a)) p_rvalid[g] = 1;
        else p_svalid[a] = 1;
        for (int c = 0; c < CH; c++) begin
          if (group_of(a, c) != g) continue;
          p_settled[a][c] = sample_out_settled[a][c];
          sample_request[a][c] = sample_out_request[a][c];
          if (active[a*CH+c]) begin
            if (!sample_out_active[a][c]) zero_valid_data++;
            p_sdata[a][c] = sample_out_data[a][c];
            p_rail[a][c] = sample_out_rail[a][c];
            data_defined[a*CH+c] = 1;
          end
        end
        sample_due[g] = -1;
      end
      if (comp_due[a] == cycle + 1) begin
        comp_output(a, active);
        comp_due[a] = -1;
      end
      // the thresholds of a lent channel are unused
      if (lending(a)) begin
        for (int c = 0; c < CH; c++) begin
          p_over[a][c]  = 0;
          p_under[a][c] = 0;
        end
        for (int k = 0; k < NUM_LEGS; k++) begin
          p_pos[a][k] = 0;
          p_neg[a][k] = 0;
        end
      end
      if (cmp_restarted[a]) begin
        for (int c = 0; c < CH; c++) begin
          value_defined[a*CH+c] = 0;
          ready_held[a*CH+c] = 0;
        end
        for (int c = 0; c < CH; c++) begin
          p_over[a][c]  = 0;
          p_under[a][c] = 0;
        end
        for (int k = 0; k < NUM_LEGS; k++) begin
          p_pos[a][k] = 0;
          p_neg[a][k] = 0;
        end
      end
      for (int c = 0; c < CH; c++) begin
        int i = a * CH + c;
        p_active[i] = active[i];
        if (!active[i]) begin
          data_defined[i] = 0;
          value_defined[i] = 0;
          ready_held[i] = 0;
          p_settled[a][c] = 0;
          p_over[a][c] = 0;
          p_under[a][c] = 0;
          if (c < NUM_LEGS) begin
            p_pos[a][c] = 0;
            p_neg[a][c] = 0;
          end
        end
      end
    end

    if (trace_channel >= 0) begin
      int i = trace_channel;
      $display("cycle %0d: K %0d E %b G %b active %b pin %b data %0d", cycle, div_k, enable_e[i],
               gate_g[i], active[i], sd_clk_o[i], $signed(sample.data[i/CH][i%CH]));
    end

    // pins and gates
    for (int i = 0; i < NUM_CH; i++) begin
      p_pin[i] = (div_k < half) && gate_g[i];
      if (div_k >= half) gate_g[i] = enable_e[i];
    end

    // divider
    if (div_k == div_d - 1) begin
      div_k = 0;
      div_d = clamp(int'(cfg.sdm_div), DIV_MIN, DIV_MAX);
      for (int i = 0; i < NUM_CH; i++) delay_s[i] = field_delay(i, div_d);
    end else begin
      div_k++;
    end
  endtask

  // synchronizers of the model, sampled at the same edge as the design's
  task automatic sample_pins();
    for (int i = 0; i < NUM_CH; i++) begin
      sync_bit2[i] = sync_bit1[i];
      sync_idx2[i] = sync_idx1[i];
      sync_bit1[i] = sd_data_i[i];
      sync_idx1[i] = data_count[i] - 1;
    end
    for (int a = 0; a < NUM_AXES; a++) begin
      ret_s3[a] = ret_s2[a];
      ret_s2[a] = ret_s1[a];
      ret_s1[a] = sd_clk_ret_i[a];
    end
  endtask

  always @(posedge clk_i) begin
    if (check_enable) begin
      compare_outputs();
      compare_res();
      for (int a = 0; a < NUM_AXES; a++) compare_status(a);
    end
    step();
    sample_pins();
    cycle++;
  end

  task automatic open_requests(input string path);
    request_fd = $fopen(path, "w");
    if (request_fd == 0) $error("cannot write %s", path);
  endtask

  task automatic close_requests();
    if (request_fd != 0) $fclose(request_fd);
    request_fd = 0;
  endtask


  initial begin
    trace = $test$plusargs("trace");
    void'($value$plusargs("trace_channel=%d", trace_channel));
    for (int k = 0; k < NUM_KINDS; k++) errors[k] = 0;
    for (int a = 0; a < NUM_AXES; a++) begin
      valid_count[a] = 0;
      settled_count[a] = 0;
      unsettled_count[a] = 0;
      comp_valid_count[a] = 0;
      lock_loss_count[a] = 0;
      dropped_sample_last[a] = 0;
      dropped_comp_last[a] = 0;
      ret_s1[a] = 0;
      ret_s2[a] = 0;
      ret_s3[a] = 0;
    end
    for (int g = 0; g < GROUPS; g++) begin
      res_valid_count[g] = 0;
      res_settled_count[g] = 0;
      res_rail_count[g] = 0;
      res_loss_count[g] = 0;
      res_fault_cycles[g] = 0;
    end
    for (int i = 0; i < NUM_CH; i++) begin
      sync_bit1[i] = 0;
      sync_bit2[i] = 0;
      sync_idx1[i] = -1;
      sync_idx2[i] = -1;
    end
  end

endmodule
