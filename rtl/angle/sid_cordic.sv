module sid_cordic
  import sid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    sid_pm_if.cordic pm,
    sid_angle_if.cordic angle
);

  localparam int DEPTH = 8;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int ITERATIONS = 16;
  localparam int STEP_W = $clog2(ITERATIONS);
  localparam int VEC_W = 34;
  localparam int PROD_W = 2 * OPERAND_W;
  localparam int CORR_STEPS = 6;
  localparam int CORR_STEP_W = $clog2(CORR_STEPS);

  // gain of sixteen iterations, Q2.32
  localparam logic signed [VEC_W-1:0] GAIN = 34'sd2608131497;

  // two pi, Q3.14
  localparam logic signed [OPERAND_W-1:0] TWO_PI = 18'sd102944;

  typedef struct packed {
    logic [AXIS_W-1:0] axis;
    sid_pair_e pair;
    logic [EVENT_TAG_W-1:0] event_tag;
    sid_angle_t angle;
  } request_t;

  typedef struct packed {
    logic [AXIS_W-1:0] axis;
    sid_pair_e pair;
    logic [EVENT_TAG_W-1:0] event_tag;
    logic [1:0] quadrant;
  } tag_t;

  function automatic logic signed [ANGLE_W-1:0] arctangent(input logic [STEP_W-1:0] step);
    case (step)
      4'd0: return 32'sh2000_0000;
      4'd1: return 32'sh12E4_051E;
      4'd2: return 32'sh09FB_385B;
      4'd3: return 32'sh0511_11D4;
      4'd4: return 32'sh028B_0D43;
      4'd5: return 32'sh0145_D7E1;
      4'd6: return 32'sh00A2_F61E;
      4'd7: return 32'sh0051_7C55;
      4'd8: return 32'sh0028_BE53;
      4'd9: return 32'sh0014_5F2F;
      4'd10: return 32'sh000A_2F98;
      4'd11: return 32'sh0005_17CC;
      4'd12: return 32'sh0002_8BE6;
      4'd13: return 32'sh0001_45F3;
      4'd14: return 32'sh0000_A2FA;
      default: return 32'sh0000_517D;
    endcase
  endfunction

  // Parallel-prefix add (Kogge-Stone). Synthesis builds a written + as a ripple of full adders,
  // which is too slow for the 34-bit steps behind the shifter and for the product sums.
  function automatic logic [PROD_W-1:0] fast_add(input logic [PROD_W-1:0] a,
                                                 input logic [PROD_W-1:0] b, input logic carry);
    logic [PROD_W-1:0] propagate;
    logic [PROD_W-1:0] group_generate;
    logic [PROD_W-1:0] group_propagate;
    propagate = a ^ b;
    group_generate = a & b;
    group_generate[0] = group_generate[0] | (propagate[0] & carry);
    group_propagate = propagate;
    for (int span = 1; span < PROD_W; span = 2 * span) begin
      for (int bit_index = PROD_W - 1; bit_index >= span; bit_index--) begin
        group_generate[bit_index] = group_generate[bit_index] |
            (group_propagate[bit_index] & group_generate[bit_index-span]);
        group_propagate[bit_index] = group_propagate[bit_index] & group_propagate[bit_index-span];
      end
    end
    return propagate ^ {group_generate[PROD_W-2:0], carry};
  endfunction

  function automatic logic signed [VEC_W-1:0] vec_add(input logic [VEC_W-1:0] a,
                                                      input logic [VEC_W-1:0] b, input logic carry);
    return VEC_W'(fast_add(PROD_W'(a), PROD_W'(b), carry));
  endfunction

  // three operands to two, sum in the low half
  function automatic logic [2*PROD_W-1:0] compress(
      input logic [PROD_W-1:0] x, input logic [PROD_W-1:0] y, input logic [PROD_W-1:0] z);
    return {((x & y) | (x & z) | (y & z)) << 1, x ^ y ^ z};
  endfunction

  // residual in turns times two pi, as carry-save shifts and adds of the positive constant
  function automatic logic signed [OPERAND_W-1:0] radians(input logic signed [OPERAND_W-1:0] value);
    logic [PROD_W-1:0] sum_bits;
    logic [PROD_W-1:0] carry_bits;
    sum_bits   = '0;
    carry_bits = '0;
    for (int bit_index = 0; bit_index < OPERAND_W; bit_index++) begin
      if (TWO_PI[bit_index]) begin
        {carry_bits, sum_bits} = compress(sum_bits, carry_bits, PROD_W'(value) << bit_index);
      end
    end
    return OPERAND_W'(fast_add(sum_bits, carry_bits, 1'b0) >> 15);
  endfunction

  // request queue
  request_t queue_q[DEPTH];
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [PTR_W:0] count_q;
  logic running_q;
  logic push;
  logic pop;
  request_t head;

  assign angle.req_ready = pm.en_cordic && running_q && (count_q != (PTR_W + 1)'(unsigned'(DEPTH)));
  assign push = angle.req_valid && angle.req_ready;

  // A request into an empty queue goes to the core in its own cycle. Its queue entry is written
  // and read at the same edge, so the pointers stay equal.
  always_comb begin
    if (count_q == '0) begin
      head = '{
          axis: angle.req_axis,
          pair: angle.req_pair,
          event_tag: angle.req_tag,
          angle: angle.req_angle
      };
    end else begin
      head = queue_q[read_ptr_q];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      queue_q[write_ptr_q] <= '{
          axis: angle.req_axis,
          pair: angle.req_pair,
          event_tag: angle.req_tag,
          angle: angle.req_angle
      };
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // rotation core, one iteration per cycle
  logic core_busy_q;
  logic [STEP_W-1:0] step_q;
  logic signed [VEC_W-1:0] x_q;
  logic signed [VEC_W-1:0] y_q;
  logic signed [ANGLE_W-1:0] z_q;
  logic signed [ANGLE_W-1:0] arctangent_q;
  tag_t core_tag_q;

  logic last_step;
  logic rotate_up;
  logic signed [VEC_W-1:0] x_shifted;
  logic signed [VEC_W-1:0] y_shifted;
  logic signed [VEC_W-1:0] x_next;
  logic signed [VEC_W-1:0] y_next;
  logic signed [ANGLE_W-1:0] z_next;
  logic signed [VEC_W-1:0] arctangent_wide;
  logic signed [ANGLE_W-1:0] head_residual;
  logic [1:0] head_quadrant;

  assign last_step = core_busy_q && (step_q == STEP_W'(unsigned'(ITERATIONS - 1)));
  assign pop = ((count_q != '0) || push) && (!core_busy_q || last_step);

  // fold into the quadrant around zero
  assign head_quadrant = head.angle[31:30] + 2'(head.angle[29]);
  assign head_residual = $signed({{2{head.angle[29]}}, head.angle[29:0]});

  // The y shifter takes its step count from a register of its own, held complemented so that
  // synthesis keeps it apart from the step counter. This halves the load on the step counter
  // ahead of the rotation adders.
  logic [STEP_W-1:0] step_inverse_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || pop) begin
      step_inverse_q <= '1;
    end else if (core_busy_q && !last_step) begin
      step_inverse_q <= step_inverse_q - 1'b1;
    end
  end

  // subtraction as the complement plus one
  assign rotate_up = !z_q[ANGLE_W-1];
  assign x_shifted = x_q >>> step_q;
  assign y_shifted = y_q >>> ~step_inverse_q;
  assign x_next = vec_add(x_q, rotate_up ? ~y_shifted : y_shifted, rotate_up);
  assign y_next = vec_add(y_q, rotate_up ? x_shifted : ~x_shifted, !rotate_up);
  assign arctangent_wide = VEC_W'(arctangent_q);
  assign z_next = ANGLE_W'(vec_add(
      VEC_W'(z_q), rotate_up ? ~arctangent_wide : arctangent_wide, rotate_up
  ));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      core_busy_q <= 1'b0;
      step_q <= '0;
    end else if (pop) begin
      core_busy_q <= 1'b1;
      step_q <= '0;
    end else if (last_step) begin
      core_busy_q <= 1'b0;
    end else if (core_busy_q) begin
      step_q <= step_q + 1'b1;
    end
  end

  // the arctangent of the next step is looked up a cycle ahead
  always_ff @(posedge clk_i) begin
    if (pop) begin
      x_q <= GAIN;
      y_q <= '0;
      z_q <= head_residual;
      arctangent_q <= arctangent('0);
      core_tag_q <= '{
          axis: head.axis,
          pair: head.pair,
          event_tag: head.event_tag,
          quadrant: head_quadrant
      };
    end else if (core_busy_q) begin
      x_q <= x_next;
      y_q <= y_next;
      z_q <= z_next;
      arctangent_q <= arctangent(step_q + 1'b1);
    end
  end

  // Residual correction. The residual is turned into radians by shifts and adds, then r c and r s
  // come from one multiplier in two stages: the product as a carry-save pair, then its sum.
  logic corr_valid_q;
  logic [CORR_STEP_W-1:0] corr_step_q;
  tag_t corr_tag_q;
  logic signed [VEC_W-1:0] cos_q;
  logic signed [VEC_W-1:0] sin_q;
  logic signed [OPERAND_W-1:0] residual_q;
  logic signed [OPERAND_W-1:0] mult_a_q;
  logic signed [OPERAND_W-1:0] mult_b_q;
  logic [PROD_W-1:0] part_sum_q;
  logic [PROD_W-1:0] part_carry_q;
  logic signed [PROD_W-1:0] product_q;
  logic [PROD_W-1:0] part_sum;
  logic [PROD_W-1:0] part_carry;
  logic signed [VEC_W-1:0] product_term;
  logic corr_last;

  sid_angle_multiplier #(
      .A_W  (OPERAND_W),
      .B_W  (OPERAND_W),
      .OUT_W(PROD_W)
  ) u_multiplier (
      .a_i(mult_a_q),
      .b_i(mult_b_q),
      .sum_o(part_sum),
      .carry_o(part_carry)
  );

  assign product_term = VEC_W'(product_q >>> 15);
  assign corr_last = corr_valid_q && (corr_step_q == CORR_STEP_W'(unsigned'(CORR_STEPS - 1)));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      corr_valid_q <= 1'b0;
      corr_step_q  <= '0;
    end else if (last_step) begin
      corr_valid_q <= 1'b1;
      corr_step_q  <= '0;
    end else if (corr_valid_q) begin
      if (corr_last) begin
        corr_valid_q <= 1'b0;
      end
      corr_step_q <= corr_step_q + 1'b1;
    end
  end

  // r c is summed in step 2 and r s in step 3
  always_ff @(posedge clk_i) begin
    if (last_step) begin
      cos_q <= x_next;
      sin_q <= y_next;
      residual_q <= OPERAND_W'(z_next);
      corr_tag_q <= core_tag_q;
    end else if (corr_valid_q) begin
      part_sum_q   <= part_sum;
      part_carry_q <= part_carry;
      product_q    <= fast_add(part_sum_q, part_carry_q, 1'b0);
      case (corr_step_q)
        3'd0: begin
          mult_a_q <= radians(residual_q);
          mult_b_q <= OPERAND_W'(cos_q >>> 16);
        end
        3'd1: mult_b_q <= OPERAND_W'(sin_q >>> 16);
        3'd3: sin_q <= vec_add(sin_q, product_term, 1'b0);
        3'd4: cos_q <= vec_add(cos_q, ~product_term, 1'b1);
        default: ;
      endcase
    end
  end

  // quadrant and rounding to Q2.30, a negated value rounded as the complement plus two
  logic res_valid_q;
  logic [AXIS_W-1:0] res_axis_q;
  sid_pair_e res_pair_q;
  logic [EVENT_TAG_W-1:0] res_tag_q;
  sid_trig_t res_sin_q;
  sid_trig_t res_cos_q;
  sid_trig_t sin_up;
  sid_trig_t sin_down;
  sid_trig_t cos_up;
  sid_trig_t cos_down;
  sid_trig_t sin_round;
  sid_trig_t cos_round;

  // Both signs are rounded in parallel and the quadrant selects afterwards, so the select's fanout
  // stays off the adder path.
  assign sin_up = TRIG_W'(vec_add(sin_q, VEC_W'(2), 1'b0) >>> 2);
  assign sin_down = TRIG_W'(vec_add(~sin_q, VEC_W'(2), 1'b0) >>> 2);
  assign cos_up = TRIG_W'(vec_add(cos_q, VEC_W'(2), 1'b0) >>> 2);
  assign cos_down = TRIG_W'(vec_add(~cos_q, VEC_W'(2), 1'b0) >>> 2);

  always_comb begin
    case (corr_tag_q.quadrant)
      2'd1: begin
        sin_round = cos_up;
        cos_round = sin_down;
      end
      2'd2: begin
        sin_round = sin_down;
        cos_round = cos_down;
      end
      2'd3: begin
        sin_round = cos_down;
        cos_round = sin_up;
      end
      default: begin
        sin_round = sin_up;
        cos_round = cos_up;
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
    end else begin
      res_valid_q <= corr_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (corr_last) begin
      res_axis_q <= corr_tag_q.axis;
      res_pair_q <= corr_tag_q.pair;
      res_tag_q  <= corr_tag_q.event_tag;
      res_sin_q  <= sin_round;
      res_cos_q  <= cos_round;
    end
  end

  assign angle.res_valid = res_valid_q;
  assign angle.res_axis  = res_axis_q;
  assign angle.res_pair  = res_pair_q;
  assign angle.res_tag   = res_tag_q;
  assign angle.res_sin   = res_sin_q;
  assign angle.res_cos   = res_cos_q;

  assign pm.cordic_busy  = (count_q != '0) || core_busy_q || corr_valid_q || res_valid_q;

endmodule
