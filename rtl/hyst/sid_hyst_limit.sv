module sid_hyst_limit
  import sid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic armed_i,
    input logic disarm_i,
    input logic candidate_i,
    input logic fresh_i,
    input logic limited_i,
    input logic sample_event_i,
    input sid_hyst_level_e level_alpha_i,
    input sid_hyst_level_e level_beta_i,
    input logic select_i,
    input logic [15:0] dwell_i,
    input logic [15:0] rate_period_i,
    input logic [7:0] burst_i,
    output logic [NUM_LEGS-1:0] state_o,
    output logic [7:0] tokens_o,
    output logic [15:0] changes_o,
    output logic [15:0] held_o
);

  localparam int TOKEN_W = 8;
  localparam int SINCE_W = 16;
  localparam logic [SINCE_W-1:0] SINCE_MAX = '1;

  typedef logic [NUM_LEGS-1:0] state_t;

  // switching table, phases a b c from bit 0 up
  localparam state_t VECTOR_100 = 3'b001;
  localparam state_t VECTOR_110 = 3'b011;
  localparam state_t VECTOR_010 = 3'b010;
  localparam state_t VECTOR_011 = 3'b110;
  localparam state_t VECTOR_001 = 3'b100;
  localparam state_t VECTOR_101 = 3'b101;
  localparam state_t VECTOR_000 = 3'b000;
  localparam state_t VECTOR_111 = 3'b111;

  state_t state_q;
  logic [SINCE_W-1:0] since_q;
  logic [TOKEN_W-1:0] tokens_q;
  logic [15:0] refill_q;
  logic [15:0] changes_q;
  logic [15:0] held_q;

  function automatic state_t zero_vector(input state_t present);
    logic two_high;
    two_high = (present[0] && present[1]) || (present[1] && present[2]) ||
        (present[0] && present[2]);
    return two_high ? VECTOR_111 : VECTOR_000;
  endfunction

  function automatic state_t table_vector(input sid_hyst_level_e alpha, input sid_hyst_level_e beta,
                                          input logic select, input state_t present);
    unique case (alpha)
      LEVEL_POS: begin
        unique case (beta)
          LEVEL_POS: return VECTOR_110;
          LEVEL_NEG: return VECTOR_101;
          default:   return VECTOR_100;
        endcase
      end
      LEVEL_NEG: begin
        unique case (beta)
          LEVEL_POS: return VECTOR_010;
          LEVEL_NEG: return VECTOR_001;
          default:   return VECTOR_011;
        endcase
      end
      default: begin
        unique case (beta)
          LEVEL_POS: return select ? VECTOR_110 : VECTOR_010;
          LEVEL_NEG: return select ? VECTOR_001 : VECTOR_101;
          default:   return zero_vector(present);
        endcase
      end
    endcase
  endfunction

  // decision
  state_t target;
  logic capacity_zero;
  logic [TOKEN_W-1:0] capacity;
  logic [TOKEN_W-1:0] tokens;
  logic rate_on;
  logic want;
  logic dwell_open;
  logic rate_open;
  logic change;
  logic refill;
  logic decision_point;

  assign target = table_vector(level_alpha_i, level_beta_i, select_i, state_q);
  assign capacity_zero = burst_i == '0;
  assign capacity = capacity_zero ? TOKEN_W'(1) : burst_i;
  assign rate_on = rate_period_i != '0;

  // a smaller capacity cuts the bucket in the cycle it applies
  assign tokens = (tokens_q > capacity) ? capacity : tokens_q;
  assign want = armed_i && candidate_i && target != state_q && (!limited_i || sample_event_i);
  assign dwell_open = since_q >= dwell_i;
  assign rate_open = !rate_on || tokens != '0;
  assign change = want && dwell_open && rate_open && !disarm_i;
  assign refill = rate_on && ({1'b0, refill_q} + 17'd1 >= {1'b0, rate_period_i});
  assign decision_point = limited_i ? sample_event_i : fresh_i;

  // token bucket
  logic [  TOKEN_W:0] tokens_sum;
  logic [TOKEN_W-1:0] tokens_d;

  always_comb begin
    tokens_sum = {1'b0, tokens} + (TOKEN_W + 1)'(refill) - (TOKEN_W + 1)'(change && rate_on);
    if (!armed_i || disarm_i || !rate_on || tokens_sum >= (TOKEN_W + 1)'(capacity)) begin
      tokens_d = capacity;
    end else begin
      tokens_d = tokens_sum[TOKEN_W-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q  <= VECTOR_000;
      since_q  <= SINCE_MAX;
      tokens_q <= '0;
      refill_q <= '0;
    end else begin
      tokens_q <= tokens_d;
      if (!armed_i || disarm_i) begin
        state_q  <= VECTOR_000;
        since_q  <= SINCE_MAX;
        refill_q <= '0;
      end else begin
        if (change) begin
          state_q <= target;
          since_q <= SINCE_W'(1);
        end else if (since_q != SINCE_MAX) begin
          since_q <= since_q + SINCE_W'(1);
        end
        refill_q <= (refill || !rate_on) ? '0 : refill_q + 16'd1;
      end
    end
  end

  // counters
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      changes_q <= '0;
      held_q <= '0;
    end else begin
      if (change) begin
        changes_q <= changes_q + 16'd1;
      end
      if (decision_point && want && !(dwell_open && rate_open)) begin
        held_q <= held_q + 16'd1;
      end
    end
  end

  assign state_o = state_q;
  assign tokens_o = (armed_i && rate_on) ? tokens : capacity;
  assign changes_o = changes_q;
  assign held_o = held_q;

endmodule
