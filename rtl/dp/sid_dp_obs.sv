module sid_dp_obs
  import sid_pkg::*;
  import sid_dp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [AXIS_W-1:0] axis_i,
    input logic write_i,
    input sid_dp_src_t dst_i,
    input sid_wide_t result_i,
    input logic clear_i,
    input logic entry_i,
    input logic [OBS_AGE_W-1:0] age_i,
    input logic [OBS_PC_W-1:0] cycles_i,
    output sid_wide_t temp_o[OBS_TEMPS],
    output sid_wide_t state_o[OBS_STATES],
    sid_obs_if.dp obs
);

  localparam int STATE_EA = int'(SRC_OBS_EA) - int'(SRC_OBS_IA);
  localparam int STATE_EB = int'(SRC_OBS_EB) - int'(SRC_OBS_IA);
  localparam int AGE_SUM_W = OBS_AGE_W + 1;

  sid_wide_t temp_q[OBS_TEMPS];
  sid_wide_t state_q[NUM_AXES][OBS_STATES];
  logic valid_q;
  logic [AXIS_W-1:0] axis_q;
  sid_wide_t alpha_q;
  sid_wide_t beta_q;
  logic [OBS_AGE_W-1:0] age_q;
  logic [AGE_SUM_W-1:0] age_sum;

  // read as written at the end of the cycle, as the other files
  always_comb begin
    for (int t = 0; t < OBS_TEMPS; t++) begin
      temp_o[t] = temp_q[t];
      if (write_i && dst_i == OBS_FIRST + SRC_W'(t)) begin
        temp_o[t] = result_i;
      end
    end
    for (int k = 0; k < OBS_STATES; k++) begin
      state_o[k] = state_q[axis_i][k];
      if (write_i && dst_i == SRC_OBS_IA + SRC_W'(k)) begin
        state_o[k] = result_i;
      end
    end
  end

  // a restart clears the states of the job's axis before the program reads them
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int t = 0; t < OBS_TEMPS; t++) begin
        temp_q[t] <= '0;
      end
      for (int n = 0; n < NUM_AXES; n++) begin
        for (int k = 0; k < OBS_STATES; k++) begin
          state_q[n][k] <= '0;
        end
      end
    end else begin
      for (int t = 0; t < OBS_TEMPS; t++) begin
        temp_q[t] <= temp_o[t];
      end
      for (int k = 0; k < OBS_STATES; k++) begin
        state_q[axis_i][k] <= clear_i ? '0 : state_o[k];
      end
    end
  end

  // The entry goes out in the cycle after done, because the last state write of the job lands in
  // the done cycle; the age counts the cycles from the issue to the entry.
  assign age_sum = AGE_SUM_W'(age_i) + AGE_SUM_W'(cycles_i) + AGE_SUM_W'(2);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      axis_q <= '0;
      alpha_q <= '0;
      beta_q <= '0;
      age_q <= '0;
    end else begin
      valid_q <= entry_i;
      if (entry_i) begin
        axis_q  <= axis_i;
        alpha_q <= state_o[STATE_EA];
        beta_q  <= state_o[STATE_EB];
        age_q   <= age_sum[AGE_SUM_W-1] ? '1 : age_sum[OBS_AGE_W-1:0];
      end
    end
  end

  assign obs.valid = valid_q;
  assign obs.axis = axis_q;
  assign obs.e_alpha = alpha_q;
  assign obs.e_beta = beta_q;
  assign obs.age = age_q;

endmodule
