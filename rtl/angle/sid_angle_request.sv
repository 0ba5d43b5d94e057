module sid_angle_request
  import sid_pkg::*;
#(
    parameter int CYCLES_W  = 16,
    parameter int LATENCY_W = 9
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM_AXES-1:0] sample_event_i,
    input logic [NUM_AXES-1:0] job_event_i,
    input sid_angle_t theta_i[NUM_AXES],
    input sid_omega_t omega_i[NUM_AXES],
    input logic [CYCLES_W-1:0] delay_i[NUM_AXES],
    input logic [CYCLES_W-1:0] advance_i[NUM_AXES],
    input logic [LATENCY_W-1:0] latency_i[NUM_AXES],
    input logic parked_i,

    output logic req_valid_o,
    output logic req_wake_o,
    input logic req_ready_i,
    output logic [AXIS_W-1:0] req_axis_o,
    output sid_pair_e req_pair_o,
    output logic [EVENT_TAG_W-1:0] req_tag_o,
    output sid_angle_t req_angle_o,
    output logic busy_o
);

  localparam int SUM_W = ANGLE_W + 8;
  localparam int FACTOR_W = CYCLES_W + 2;
  localparam int SLOTS = 2 * NUM_AXES;
  localparam int SLOT_W = $clog2(SLOTS);

  typedef enum logic {
    KIND_VERTEX = 1'b0,
    KIND_OUT = 1'b1
  } kind_e;

  // events in park start no work
  logic [NUM_AXES-1:0] sample_start;
  logic [NUM_AXES-1:0] job_start;

  assign sample_start = sample_event_i & ~{NUM_AXES{parked_i}};
  assign job_start = job_event_i & ~{NUM_AXES{parked_i}};

  // Event tags. Each job event of an axis takes the next tag, modulo 4, and both requests of the
  // event carry it. The scheduler counts the same events, so it can tell a stale pair. A job event
  // in park still takes its tag but starts no requests, so event_tag_q keeps the tag of the last
  // event that did.
  logic [EVENT_TAG_W-1:0] tag_count_q[NUM_AXES];
  logic [EVENT_TAG_W-1:0] event_tag_q[NUM_AXES];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int n = 0; n < NUM_AXES; n++) begin
        tag_count_q[n] <= '0;
        event_tag_q[n] <= '0;
      end
    end else begin
      for (int n = 0; n < NUM_AXES; n++) begin
        if (job_event_i[n]) begin
          tag_count_q[n] <= tag_count_q[n] + 1'b1;
        end
        if (job_start[n]) begin
          event_tag_q[n] <= tag_count_q[n];
        end
      end
    end
  end

  // snapshots at the events
  sid_angle_t vertex_theta_q[NUM_AXES];
  sid_omega_t vertex_omega_q[NUM_AXES];
  sid_angle_t out_theta_q[NUM_AXES];
  sid_omega_t out_omega_q[NUM_AXES];
  logic [NUM_AXES-1:0] vertex_need_q;
  logic [NUM_AXES-1:0] out_need_q;
  logic [NUM_AXES-1:0] vertex_inflight_q;

  // Issue to the multiplier, vertices first. An angle is issued in the cycle of its event when the
  // multiplier is free, from theta and omega at the inputs.
  logic issue;
  logic [AXIS_W-1:0] issue_axis;
  kind_e issue_kind;
  logic issue_live;
  logic [NUM_AXES-1:0] vertex_want;
  logic [NUM_AXES-1:0] out_want;

  assign vertex_want = vertex_need_q | sample_start;
  assign out_want = out_need_q | job_start;

  always_comb begin
    issue = 1'b0;
    issue_axis = '0;
    issue_kind = KIND_VERTEX;
    for (int n = NUM_AXES - 1; n >= 0; n--) begin
      if (out_want[n]) begin
        issue = 1'b1;
        issue_axis = AXIS_W'(unsigned'(n));
        issue_kind = KIND_OUT;
      end
    end
    for (int n = NUM_AXES - 1; n >= 0; n--) begin
      if (vertex_want[n]) begin
        issue = 1'b1;
        issue_axis = AXIS_W'(unsigned'(n));
        issue_kind = KIND_VERTEX;
      end
    end
    issue_live = (issue_kind == KIND_VERTEX) ? sample_start[issue_axis] : job_start[issue_axis];
  end

  logic write_valid;
  logic [AXIS_W-1:0] write_axis;
  kind_e write_kind;
  logic [EVENT_TAG_W-1:0] write_tag;
  sid_angle_t write_angle;

  always_ff @(posedge clk_i) begin
    for (int n = 0; n < NUM_AXES; n++) begin
      if (sample_start[n]) begin
        vertex_theta_q[n] <= theta_i[n];
        vertex_omega_q[n] <= omega_i[n];
      end
      if (job_start[n]) begin
        out_theta_q[n] <= theta_i[n];
        out_omega_q[n] <= omega_i[n];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      vertex_need_q <= '0;
      out_need_q <= '0;
      vertex_inflight_q <= '0;
    end else begin
      for (int n = 0; n < NUM_AXES; n++) begin
        if (write_valid && (write_axis == AXIS_W'(unsigned'(n))) && (write_kind == KIND_VERTEX)) begin
          vertex_inflight_q[n] <= 1'b0;
        end
        if (issue && (issue_axis == AXIS_W'(unsigned'(n)))) begin
          if (issue_kind == KIND_VERTEX) begin
            vertex_need_q[n] <= 1'b0;
            vertex_inflight_q[n] <= 1'b1;
          end else begin
            out_need_q[n] <= 1'b0;
          end
        end
        if (sample_start[n] && !(issue && issue_live && (issue_kind == KIND_VERTEX) &&
                                 (issue_axis == AXIS_W'(unsigned'(n))))) begin
          vertex_need_q[n] <= 1'b1;
        end
        if (job_start[n] && !(issue && issue_live && (issue_kind == KIND_OUT) &&
                              (issue_axis == AXIS_W'(unsigned'(n))))) begin
          out_need_q[n] <= 1'b1;
        end
      end
    end
  end

  // Multiply-add, theta + (omega x cycles + 128) / 256, with the pin-to-theta latency added back.
  // The product is formed modulo 2^40 as one row per factor bit and reduced to a sum and a carry
  // vector in carry-save adders, so the first stage holds no carry chain. The second stage adds the
  // pair, theta and the rounding constant through a carry-save adder and one prefix adder.
  logic stage0_valid_q;
  logic stage1_valid_q;
  logic stage2_valid_q;
  logic [AXIS_W-1:0] stage0_axis_q;
  logic [AXIS_W-1:0] stage1_axis_q;
  logic [AXIS_W-1:0] stage2_axis_q;
  kind_e stage0_kind_q;
  kind_e stage1_kind_q;
  kind_e stage2_kind_q;
  logic [EVENT_TAG_W-1:0] stage0_tag_q;
  logic [EVENT_TAG_W-1:0] stage1_tag_q;
  logic [EVENT_TAG_W-1:0] stage2_tag_q;
  sid_angle_t stage0_theta_q;
  sid_angle_t stage1_theta_q;
  sid_omega_t stage0_omega_q;
  logic signed [FACTOR_W-1:0] stage0_factor_q;
  logic [SUM_W-1:0] product_sum_q;
  logic [SUM_W-1:0] product_carry_q;
  sid_angle_t result_q;
  logic [SUM_W-1:0] product_sum;
  logic [SUM_W-1:0] product_carry;
  logic [SUM_W-1:0] addend;
  logic [SUM_W-1:0] final_sum;
  logic [SUM_W-1:0] final_carry;

  // the low byte of the total only carries into the angle
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SUM_W-1:0] total;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stage0_valid_q <= 1'b0;
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
    end else begin
      stage0_valid_q <= issue;
      stage1_valid_q <= stage0_valid_q;
      stage2_valid_q <= stage1_valid_q;
    end
  end

  logic [FACTOR_W-1:0] vertex_cycles;
  logic [FACTOR_W-1:0] out_cycles;

  assign vertex_cycles = FACTOR_W'(latency_i[issue_axis]) - FACTOR_W'(delay_i[issue_axis]);
  assign out_cycles = FACTOR_W'(advance_i[issue_axis]) + FACTOR_W'(latency_i[issue_axis]);

  sid_angle_multiplier #(
      .A_W  (OMEGA_W),
      .B_W  (FACTOR_W),
      .OUT_W(SUM_W)
  ) u_multiplier (
      .a_i(stage0_omega_q),
      .b_i(stage0_factor_q),
      .sum_o(product_sum),
      .carry_o(product_carry)
  );

  // theta and rounding joined in one more carry-save step
  assign addend = {stage1_theta_q, 8'd128};
  assign final_sum = product_sum_q ^ product_carry_q ^ addend;
  assign final_carry = ((product_sum_q & product_carry_q) | (product_sum_q & addend) |
      (product_carry_q & addend)) << 1;

  sid_prefix_adder #(
      .WIDTH(SUM_W)
  ) u_total (
      .a_i(final_sum),
      .b_i(final_carry),
      .carry_i(1'b0),
      .sum_o(total)
  );

  always_ff @(posedge clk_i) begin
    if (issue) begin
      stage0_axis_q <= issue_axis;
      stage0_kind_q <= issue_kind;
      // the tag of an event takes its new value at the end of the event's cycle
      stage0_tag_q  <= issue_live ? tag_count_q[issue_axis] : event_tag_q[issue_axis];
      if (issue_live) begin
        stage0_theta_q <= theta_i[issue_axis];
        stage0_omega_q <= omega_i[issue_axis];
      end else if (issue_kind == KIND_VERTEX) begin
        stage0_theta_q <= vertex_theta_q[issue_axis];
        stage0_omega_q <= vertex_omega_q[issue_axis];
      end else begin
        stage0_theta_q <= out_theta_q[issue_axis];
        stage0_omega_q <= out_omega_q[issue_axis];
      end
      stage0_factor_q <= (issue_kind == KIND_VERTEX) ? $signed(vertex_cycles) :
          $signed(out_cycles);
    end
    stage1_axis_q <= stage0_axis_q;
    stage1_kind_q <= stage0_kind_q;
    stage1_tag_q <= stage0_tag_q;
    stage1_theta_q <= stage0_theta_q;
    product_sum_q <= product_sum;
    product_carry_q <= product_carry;
    stage2_axis_q <= stage1_axis_q;
    stage2_kind_q <= stage1_kind_q;
    stage2_tag_q <= stage1_tag_q;
    result_q <= total[SUM_W-1:8];
  end

  assign write_valid = stage2_valid_q;
  assign write_axis  = stage2_axis_q;
  assign write_kind  = stage2_kind_q;
  assign write_tag   = stage2_tag_q;
  assign write_angle = result_q;

  // angles in hand and requests waiting
  sid_angle_t vertex_angle_q[NUM_AXES];
  sid_angle_t out_angle_q[NUM_AXES];
  logic [EVENT_TAG_W-1:0] out_tag_q[NUM_AXES];
  logic [NUM_AXES-1:0] park_pending_q;
  logic [NUM_AXES-1:0] out_pending_q;
  logic [NUM_AXES-1:0] vertex_write;
  logic [SLOTS-1:0] candidate;
  logic load;
  logic select_valid;
  logic [SLOT_W-1:0] select;
  logic [AXIS_W-1:0] select_axis;
  sid_pair_e select_pair;

  // a vertex is requested in the cycle of its write, from the stage register
  always_comb begin
    for (int n = 0; n < NUM_AXES; n++) begin
      vertex_write[n] = write_valid && (write_kind == KIND_VERTEX) &&
          (write_axis == AXIS_W'(unsigned'(n)));
      candidate[2*n] = park_pending_q[n] && !vertex_need_q[n] &&
          (!vertex_inflight_q[n] || vertex_write[n]);
      candidate[2*n+1] = out_pending_q[n];
    end
  end

  always_comb begin
    select_valid = 1'b0;
    select = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (candidate[slot]) begin
        select_valid = 1'b1;
        select = SLOT_W'(unsigned'(slot));
      end
    end
  end

  assign select_axis = select[SLOT_W-1:1];
  assign select_pair = select[0] ? PAIR_OUT : PAIR_PARK;
  assign load = !req_valid_o || req_ready_i;

  // The CORDIC clock starts a cycle ahead of the request, so the request is accepted as it is
  // presented.
  assign req_wake_o = select_valid;

  // An asynchronous job event can ask for the Park pair before the axis's first vertex, so the
  // angles in hand start from zero rather than from an unknown value.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      vertex_angle_q <= '{default: '0};
      out_angle_q <= '{default: '0};
      out_tag_q <= '{default: '0};
    end else if (write_valid) begin
      if (write_kind == KIND_VERTEX) begin
        vertex_angle_q[write_axis] <= write_angle;
      end else begin
        out_angle_q[write_axis] <= write_angle;
        out_tag_q[write_axis]   <= write_tag;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      park_pending_q <= '0;
      out_pending_q  <= '0;
    end else begin
      for (int n = 0; n < NUM_AXES; n++) begin
        if (load && select_valid && (select_axis == AXIS_W'(unsigned'(n)))) begin
          if (select_pair == PAIR_PARK) begin
            park_pending_q[n] <= 1'b0;
          end else begin
            out_pending_q[n] <= 1'b0;
          end
        end
        if (job_start[n]) begin
          park_pending_q[n] <= 1'b1;
        end
        if (write_valid && (write_axis == AXIS_W'(unsigned'(n))) && (write_kind == KIND_OUT)) begin
          out_pending_q[n] <= 1'b1;
        end
      end
    end
  end

  // request register, held until accepted
  logic req_valid_q;
  logic [AXIS_W-1:0] req_axis_q;
  sid_pair_e req_pair_q;
  logic [EVENT_TAG_W-1:0] req_tag_q;
  sid_angle_t req_angle_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (load) begin
      req_valid_q <= select_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load && select_valid) begin
      req_axis_q <= select_axis;
      req_pair_q <= select_pair;
      if (select_pair == PAIR_OUT) begin
        req_angle_q <= out_angle_q[select_axis];
      end else if (vertex_write[select_axis]) begin
        req_angle_q <= write_angle;
      end else begin
        req_angle_q <= vertex_angle_q[select_axis];
      end
      req_tag_q <= (select_pair == PAIR_PARK) ? event_tag_q[select_axis] : out_tag_q[select_axis];
    end
  end

  assign req_valid_o = req_valid_q;
  assign req_axis_o  = req_axis_q;
  assign req_pair_o  = req_pair_q;
  assign req_tag_o   = req_tag_q;
  assign req_angle_o = req_angle_q;

  // work that ends in a cordic request; a vertex alone ends in none, so it may finish in park
  assign busy_o = (|job_start) || (|out_need_q) ||
      (stage0_valid_q && stage0_kind_q == KIND_OUT) ||
      (stage1_valid_q && stage1_kind_q == KIND_OUT) ||
      (stage2_valid_q && stage2_kind_q == KIND_OUT) ||
      (|park_pending_q) || (|out_pending_q) || req_valid_q;

endmodule
