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
    sid_angle_t angle;
  } request_t;

  typedef struct packed {
    logic [AXIS_W-1:0] axis;
    sid_pair_e pair;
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
  assign head = queue_q[read_ptr_q];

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
  tag_t core_tag_q;

  logic last_step;
  logic rotate_up;
  logic signed [VEC_W-1:0] x_shifted;
  logic signed [VEC_W-1:0] y_shifted;
  logic signed [VEC_W-1:0] x_next;
  logic signed [VEC_W-1:0] y_next;
  logic signed [ANGLE_W-1:0] z_next;
  logic signed [ANGLE_W-1:0] head_residual;
  logic [1:0] head_quadrant;

  assign last_step = core_busy_q && (step_q == STEP_W'(unsigned'(ITERATIONS - 1)));
  assign pop = (count_q != '0) && (!core_busy_q || last_step);

  // fold into the quadrant around zero
  assign head_quadrant = head.angle[31:30] + 2'(head.angle[29]);
  assign head_residual = $signed({{2{head.angle[29]}}, head.angle[29:0]});

  assign rotate_up = !z_q[ANGLE_W-1];
  assign x_shifted = x_q >>> step_q;
  assign y_shifted = y_q >>> step_q;
  assign x_next = rotate_up ? x_q - y_shifted : x_q + y_shifted;
  assign y_next = rotate_up ? y_q + x_shifted : y_q - x_shifted;
  assign z_next = rotate_up ? z_q - arctangent(step_q) : z_q + arctangent(step_q);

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

  always_ff @(posedge clk_i) begin
    if (pop) begin
      x_q <= GAIN;
      y_q <= '0;
      z_q <= head_residual;
      core_tag_q <= '{axis: head.axis, pair: head.pair, quadrant: head_quadrant};
    end else if (core_busy_q) begin
      x_q <= x_next;
      y_q <= y_next;
      z_q <= z_next;
    end
  end

  // residual correction on one multiplier
  logic corr_valid_q;
  logic [CORR_STEP_W-1:0] corr_step_q;
  tag_t corr_tag_q;
  logic signed [VEC_W-1:0] cos_q;
  logic signed [VEC_W-1:0] sin_q;
  logic signed [OPERAND_W-1:0] residual_q;
  logic signed [OPERAND_W-1:0] residual_rad_q;
  logic signed [PROD_W-1:0] product_q;
  logic signed [OPERAND_W-1:0] mult_a;
  logic signed [OPERAND_W-1:0] mult_b;
  logic signed [OPERAND_W-1:0] product_rad;
  logic signed [TRIG_W-1:0] sin_round;
  logic signed [TRIG_W-1:0] cos_round;

  assign product_rad = $signed(product_q[OPERAND_W+14:15]);
  assign sin_round   = TRIG_W'((sin_q + VEC_W'(2)) >>> 2);
  assign cos_round   = TRIG_W'((cos_q + VEC_W'(2)) >>> 2);

  always_comb begin
    mult_a = residual_q;
    mult_b = TWO_PI;
    case (corr_step_q)
      3'd1: begin
        mult_a = product_rad;
        mult_b = OPERAND_W'(cos_q >>> 16);
      end
      3'd2: begin
        mult_a = residual_rad_q;
        mult_b = OPERAND_W'(sin_q >>> 16);
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      corr_valid_q <= 1'b0;
      corr_step_q  <= '0;
    end else if (last_step) begin
      corr_valid_q <= 1'b1;
      corr_step_q  <= '0;
    end else if (corr_valid_q) begin
      if (corr_step_q == CORR_STEP_W'(unsigned'(CORR_STEPS - 1))) begin
        corr_valid_q <= 1'b0;
      end
      corr_step_q <= corr_step_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (last_step) begin
      cos_q <= x_next;
      sin_q <= y_next;
      residual_q <= OPERAND_W'(z_next);
      corr_tag_q <= core_tag_q;
    end else if (corr_valid_q) begin
      product_q <= mult_a * mult_b;
      case (corr_step_q)
        3'd1: residual_rad_q <= product_rad;
        3'd2: sin_q <= sin_q + VEC_W'(product_q >>> 15);
        3'd3: cos_q <= cos_q - VEC_W'(product_q >>> 15);
        3'd4: begin
          sin_q <= VEC_W'(sin_round);
          cos_q <= VEC_W'(cos_round);
        end
        default: ;
      endcase
    end
  end

  // quadrant and result
  logic res_valid_q;
  logic [AXIS_W-1:0] res_axis_q;
  sid_pair_e res_pair_q;
  sid_trig_t res_sin_q;
  sid_trig_t res_cos_q;
  sid_trig_t sin_folded;
  sid_trig_t cos_folded;

  always_comb begin
    case (corr_tag_q.quadrant)
      2'd1: begin
        sin_folded = TRIG_W'(cos_q);
        cos_folded = -TRIG_W'(sin_q);
      end
      2'd2: begin
        sin_folded = -TRIG_W'(sin_q);
        cos_folded = -TRIG_W'(cos_q);
      end
      2'd3: begin
        sin_folded = -TRIG_W'(cos_q);
        cos_folded = TRIG_W'(sin_q);
      end
      default: begin
        sin_folded = TRIG_W'(sin_q);
        cos_folded = TRIG_W'(cos_q);
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
    end else begin
      res_valid_q <= corr_valid_q && (corr_step_q == CORR_STEP_W'(unsigned'(CORR_STEPS - 1)));
    end
  end

  always_ff @(posedge clk_i) begin
    if (corr_valid_q && (corr_step_q == CORR_STEP_W'(unsigned'(CORR_STEPS - 1)))) begin
      res_axis_q <= corr_tag_q.axis;
      res_pair_q <= corr_tag_q.pair;
      res_sin_q  <= sin_folded;
      res_cos_q  <= cos_folded;
    end
  end

  assign angle.res_valid = res_valid_q;
  assign angle.res_axis  = res_axis_q;
  assign angle.res_pair  = res_pair_q;
  assign angle.res_sin   = res_sin_q;
  assign angle.res_cos   = res_cos_q;

  assign pm.cordic_busy  = (count_q != '0) || core_busy_q || corr_valid_q || res_valid_q;

endmodule
