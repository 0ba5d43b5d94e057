module sid_pm
  import sid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic presetn_i,
    sid_cfg_if.pm cfg,
    sid_pm_if.pm pm,
    sid_angle_if.pm angle,
    output logic clk_dp_o,
    output logic clk_cordic_o,
    output logic [NUM_AXES-1:0] clk_axis_o,
    output logic [NUM_AXES-1:0] clk_filter_o,
    output logic clk_res_o,
    output logic clk_cap_o
);

  localparam int GUARD_CYCLES = 2;
  localparam int GUARD_W = 2;

  typedef enum logic [1:0] {
    PARK_RUN = 2'd0,
    PARK_STOP = 2'd1,
    PARK_PARKED = 2'd2,
    PARK_WAKE = 2'd3
  } park_state_e;

  typedef struct packed {
    logic [14:0] reserved;
    logic en_res;
    logic [NUM_AXES-1:0] en_mod;
    logic isolate_dp;
    logic en_cap;
    logic [NUM_AXES-1:0] en_filter;
    logic en_cordic;
    logic en_dp;
    park_state_e state;
    logic park_stop;
    logic parked;
  } glb_status_t;

  logic reset_active;

  assign reset_active = !rst_ni || !presetn_i;

  // park state machine
  park_state_e state_q;
  logic [GUARD_W-1:0] guard_q;
  logic guard_done;
  logic work_idle;
  logic parked_entry;

  assign guard_done = guard_q >= GUARD_W'(unsigned'(GUARD_CYCLES - 1));
  assign work_idle = !pm.dp_request && !pm.dp_busy && !angle.req_valid && !angle.busy &&
      !pm.cordic_busy && !pm.res_work;
  assign parked_entry = (state_q == PARK_STOP) && cfg.park_request && guard_done && work_idle;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= PARK_RUN;
      guard_q <= '0;
    end else begin
      case (state_q)
        PARK_RUN: begin
          guard_q <= '0;
          if (cfg.park_request) begin
            state_q <= PARK_STOP;
          end
        end
        PARK_STOP: begin
          if (!cfg.park_request) begin
            state_q <= PARK_RUN;
          end else if (parked_entry) begin
            state_q <= PARK_PARKED;
            guard_q <= '0;
          end else if (!guard_done) begin
            guard_q <= guard_q + 1'b1;
          end
        end
        PARK_PARKED: begin
          guard_q <= '0;
          if (!cfg.park_request) begin
            state_q <= PARK_WAKE;
          end
        end
        PARK_WAKE: begin
          if (guard_done) begin
            state_q <= PARK_RUN;
            guard_q <= '0;
          end else begin
            guard_q <= guard_q + 1'b1;
          end
        end
        default: begin
          state_q <= PARK_RUN;
          guard_q <= '0;
        end
      endcase
    end
  end

  logic parked_q;
  logic park_stop_q;
  logic evt_parked_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      evt_parked_q <= 1'b0;
    end else begin
      evt_parked_q <= parked_entry;
    end
  end

  assign parked_q = (state_q == PARK_PARKED) || (state_q == PARK_WAKE);
  assign park_stop_q = state_q != PARK_RUN;

  assign pm.parked = parked_q;
  assign pm.park_stop = park_stop_q;
  assign cfg.evt_parked = evt_parked_q;

  // lent channels and resolvers keep running in park
  logic [NUM_AXES-1:0] lend_active;
  logic [NUM_AXES-1:0] axis_run;
  logic res_active;

  for (genvar n = 0; n < NUM_AXES; n++) begin : g_lend
    assign lend_active[n] = cfg.lend[n] && (|cfg.ch_enable[n]);
  end

  assign axis_run   = (state_q == PARK_PARKED) ? '0 : cfg.axis_enable;
  assign res_active = (|cfg.res_on) || pm.res_busy;

  // the observer slots of enabled sensorless axes run in the resolver domain
  logic sensorless_active;

  assign sensorless_active = (|(cfg.sensorless & cfg.axis_enable)) && !parked_q;

  // domain enable registers
  logic en_dp_q;
  logic en_cordic_q;
  logic [NUM_AXES-1:0] en_axis_q;
  logic [NUM_AXES-1:0] en_filter_q;
  logic en_res_q;
  logic en_cap_q;
  logic isolate_dp_q;

  always_ff @(posedge clk_i) begin
    if (reset_active) begin
      en_dp_q <= 1'b1;
      en_cordic_q <= 1'b1;
      en_axis_q <= '1;
      en_filter_q <= '1;
      en_res_q <= 1'b1;
      en_cap_q <= 1'b1;
    end else begin
      en_dp_q <= pm.dp_request || pm.dp_busy;
      en_cordic_q <= angle.req_valid || angle.req_wake || pm.cordic_busy;
      en_axis_q <= axis_run;
      en_filter_q <= axis_run | lend_active;
      en_res_q <= res_active || sensorless_active;
      en_cap_q <= pm.cap_busy && !parked_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      isolate_dp_q <= 1'b1;
    end else begin
      isolate_dp_q <= !(pm.dp_request || pm.dp_busy);
    end
  end

  // The reset inputs also force the enables directly, so the first reset cycle already clocks every
  // domain before the registers have taken their reset value.
  logic en_dp;
  logic en_cordic;
  logic [NUM_AXES-1:0] en_axis;
  logic [NUM_AXES-1:0] en_filter;
  logic en_res;
  logic en_cap;

  assign en_dp = en_dp_q || reset_active;
  assign en_cordic = en_cordic_q || reset_active;
  assign en_axis = en_axis_q | {NUM_AXES{reset_active}};
  assign en_filter = en_filter_q | {NUM_AXES{reset_active}};
  assign en_res = en_res_q || reset_active;
  assign en_cap = en_cap_q || reset_active;

  assign pm.en_dp = en_dp;
  assign pm.en_cordic = en_cordic;
  assign pm.en_axis = en_axis;
  assign pm.en_filter = en_filter;
  assign pm.en_res = en_res;
  assign pm.en_cap = en_cap;
  assign pm.isolate_dp = isolate_dp_q;

  // clock gates
  sid_clock_gate u_gate_dp (
      .clk_i(clk_i),
      .en_i(en_dp),
      .test_en_i(1'b0),
      .clk_o(clk_dp_o)
  );

  sid_clock_gate u_gate_cordic (
      .clk_i(clk_i),
      .en_i(en_cordic),
      .test_en_i(1'b0),
      .clk_o(clk_cordic_o)
  );

  for (genvar n = 0; n < NUM_AXES; n++) begin : g_axis_gate
    sid_clock_gate u_gate_axis (
        .clk_i(clk_i),
        .en_i(en_axis[n]),
        .test_en_i(1'b0),
        .clk_o(clk_axis_o[n])
    );

    sid_clock_gate u_gate_filter (
        .clk_i(clk_i),
        .en_i(en_filter[n]),
        .test_en_i(1'b0),
        .clk_o(clk_filter_o[n])
    );
  end

  sid_clock_gate u_gate_res (
      .clk_i(clk_i),
      .en_i(en_res),
      .test_en_i(1'b0),
      .clk_o(clk_res_o)
  );

  sid_clock_gate u_gate_cap (
      .clk_i(clk_i),
      .en_i(en_cap),
      .test_en_i(1'b0),
      .clk_o(clk_cap_o)
  );

  // enabled-cycle counters
  logic [PM_COUNT_WORDS-1:0] count_enable;
  sid_word_t count_q[PM_COUNT_WORDS];

  always_comb begin
    count_enable = '0;
    count_enable[PM_COUNT_TOTAL] = 1'b1;
    count_enable[PM_COUNT_DP] = en_dp;
    count_enable[PM_COUNT_CORDIC] = en_cordic;
    count_enable[PM_COUNT_FILTER0+:NUM_AXES] = en_filter;
    count_enable[PM_COUNT_CAP] = en_cap;
    count_enable[PM_COUNT_MOD0+:NUM_AXES] = en_axis;
    count_enable[PM_COUNT_RES] = en_res;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int w = 0; w < PM_COUNT_WORDS; w++) begin
        count_q[w] <= '0;
      end
    end else begin
      for (int w = 0; w < PM_COUNT_WORDS; w++) begin
        if (count_enable[w]) begin
          count_q[w] <= count_q[w] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int w = 0; w < PM_COUNT_WORDS; w++) begin
      cfg.pm_count[w] = count_q[w];
    end
  end

  // status
  glb_status_t status;

  always_comb begin
    status = '0;
    status.parked = parked_q;
    status.park_stop = park_stop_q;
    status.state = state_q;
    status.en_dp = en_dp;
    status.en_cordic = en_cordic;
    status.en_filter = en_filter;
    status.en_cap = en_cap;
    status.isolate_dp = isolate_dp_q;
    status.en_mod = en_axis;
    status.en_res = en_res;
  end

  assign cfg.glb_status = status;

endmodule
