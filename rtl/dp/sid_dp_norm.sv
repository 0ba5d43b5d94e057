module sid_dp_norm
  import sid_pkg::*;
  import sid_dp_pkg::*;
(
    input sid_wide_t value_i,
    input logic [LEAD_W-1:0] lead_i,
    input logic [WIDE_W-1:0] lead_onehot_i,
    output sid_dp_operand_t norm_o,
    output sid_dp_operand_t recip_o,
    output sid_dp_operand_t rsqrt_o,
    output sid_dp_operand_t square_o
);

  localparam int NORM_EXP = OPERAND_W - 1 + LOW_W - FRAC_W;
  localparam int SEED_BIAS = WIDE_W - 2 - FRAC_W;
  localparam sid_dp_mant_t MANT_MAX = {1'b0, {(OPERAND_W - 1) {1'b1}}};

  sid_wide_t shifted;
  logic [RECIP_INDEX_W-1:0] recip_index;
  logic [RSQRT_INDEX_W-1:0] rsqrt_index;
  logic [SEED_W-1:0] recip_mant;
  logic [SEED_W-1:0] rsqrt_mant;
  logic [SEED_W-1:0] square_mant;
  sid_dp_exp_t rsqrt_exp;

  // normalising shift, one select per count
  always_comb begin
    shifted = '0;
    for (int k = 0; k < WIDE_W; k++) begin
      if (lead_onehot_i[k]) begin
        shifted = shifted | (value_i <<< k);
      end
    end
  end

  // rounded mantissa, the largest one is not rounded up
  always_comb begin
    norm_o.mant = shifted[WIDE_W-1-:OPERAND_W];
    if (shifted[WIDE_W-OPERAND_W-1] && norm_o.mant != MANT_MAX) begin
      norm_o.mant = norm_o.mant + 1'b1;
    end
    norm_o.exp = EXP_W'(NORM_EXP) - EXP_W'(lead_i);
  end

  // seeds of a positive value, the index skips the leading one
  assign recip_index = shifted[WIDE_W-3-:RECIP_INDEX_W];
  assign rsqrt_index = {lead_i[0], shifted[WIDE_W-3-:RECIP_INDEX_W]};
  assign rsqrt_exp   = EXP_W'(lead_i[LEAD_W-1:1]) - EXP_W'(SEED_BIAS / 2) + EXP_W'(lead_i[0]);

  sid_dp_seed u_seed (
      .recip_index(recip_index),
      .rsqrt_index(rsqrt_index),
      .recip_mant (recip_mant),
      .rsqrt_mant (rsqrt_mant),
      .square_mant(square_mant)
  );

  assign recip_o.mant  = OPERAND_W'(recip_mant);
  assign recip_o.exp   = EXP_W'(lead_i) - EXP_W'(SEED_BIAS);
  assign rsqrt_o.mant  = OPERAND_W'(rsqrt_mant);
  assign rsqrt_o.exp   = rsqrt_exp;
  assign square_o.mant = OPERAND_W'(square_mant);
  assign square_o.exp  = (rsqrt_exp <<< 1) - EXP_W'(lead_i[0]);

endmodule
