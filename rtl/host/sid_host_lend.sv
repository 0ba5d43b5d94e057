module sid_host_lend
  import sid_pkg::*;
(
    input sid_word_t ctrl_i[NUM_AXES],
    input logic [AXIS_W-1:0] axis_i,
    input sid_word_t wdata_i,
    input logic [3:0] wstrb_i,
    output logic refuse_o
);

  localparam int LEND_LSB = AX_CTRL_LEND;
  localparam int LEND_BITS = AX_CTRL_PAIR - AX_CTRL_LEND + 1;

  sid_word_t old_value;
  sid_word_t new_value;
  logic fields_change;
  logic sets_lend;
  logic clears_lend;
  logic [AXIS_W-1:0] new_lender;
  logic new_pair;
  logic [NUM_AXES-1:0] other_lends;
  logic [NUM_AXES-1:0] other_uses_axis;
  logic [NUM_AXES-1:0] other_uses_resolver;
  logic two_others_lend;
  logic source_refused;
  logic sensorless_refused;

  assign old_value = ctrl_i[axis_i];

  // the value the write would leave, bytes with a low strobe keep their old bits
  always_comb begin
    new_value = old_value;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      if (wstrb_i[byte_index]) begin
        new_value[8*byte_index+:8] = wdata_i[8*byte_index+:8];
      end
    end
  end

  assign fields_change = new_value[LEND_LSB+:LEND_BITS] != old_value[LEND_LSB+:LEND_BITS];
  assign sets_lend = !old_value[AX_CTRL_LEND] && new_value[AX_CTRL_LEND];
  assign clears_lend = old_value[AX_CTRL_LEND] && !new_value[AX_CTRL_LEND];
  assign new_lender = new_value[AX_CTRL_LENDER_LSB+:AXIS_W];
  assign new_pair = new_value[AX_CTRL_PAIR];

  // the other axes as they stand
  always_comb begin
    for (int other = 0; other < NUM_AXES; other++) begin
      logic is_other;
      logic source;
      is_other = AXIS_W'(other) != axis_i;
      source = is_other && ctrl_i[other][AX_CTRL_RES_SOURCE];
      other_lends[other] = is_other && ctrl_i[other][AX_CTRL_LEND];
      other_uses_axis[other] = source && ctrl_i[other][AX_CTRL_LENDER_LSB+:AXIS_W] == axis_i;
      other_uses_resolver[other] = source
          && ctrl_i[other][AX_CTRL_LENDER_LSB+:AXIS_W] == new_lender
          && ctrl_i[other][AX_CTRL_PAIR] == new_pair;
    end
  end

  // at most two lenders, so two other lenders are a pair of them
  always_comb begin
    two_others_lend = 1'b0;
    for (int first = 0; first < NUM_AXES; first++) begin
      for (int second = first + 1; second < NUM_AXES; second++) begin
        two_others_lend |= other_lends[first] && other_lends[second];
      end
    end
  end

  assign source_refused = new_value[AX_CTRL_RES_SOURCE]
                       && (new_lender == axis_i || !ctrl_i[new_lender][AX_CTRL_LEND]
                           || (|other_uses_resolver));

  // a sensorless axis changes its source only while disabled, and never lends or takes a resolver
  assign sensorless_refused = (old_value[AX_CTRL_ENABLE]
                               && new_value[AX_CTRL_SENSORLESS] != old_value[AX_CTRL_SENSORLESS])
                           || (new_value[AX_CTRL_SENSORLESS]
                               && (new_value[AX_CTRL_RES_SOURCE] || new_value[AX_CTRL_LEND]));

  // A lending axis is never enabled, whether or not the write touches the lending fields, and an
  // axis that lends is stopped before it is enabled, so that its filters restart from a start strobe.
  assign refuse_o = (new_value[AX_CTRL_ENABLE] && (new_value[AX_CTRL_LEND] || old_value[AX_CTRL_LEND]))
                 || (fields_change && (old_value[AX_CTRL_ENABLE]
                                       || (sets_lend && two_others_lend)
                                       || (clears_lend && (|other_uses_axis))
                                       || source_refused))
                 || sensorless_refused;

endmodule
