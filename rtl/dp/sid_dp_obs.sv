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
    input logic disabled_i,
    input logic [NUM_AXES-1:0] axis_enable_i,
    input logic [OBS_AGE_W-1:0] age_i,
    input logic [OBS_PC_W-1:0] cycles_i,
    output sid_wide_t temp_o[OBS_TEMPS],
    output sid_wide_t state_o[OBS_STATES],
    output logic pending_o,
    sid_obs_if.dp obs
);

  localparam int AGE_SUM_W = OBS_AGE_W + 1;

  sid_wide_t temp_q[OBS_TEMPS];
  sid_wide_t state_q[NUM_AXES][OBS_STATES];
  logic valid_q;
  logic dropped_q;
  logic [OBS_WAIT_W-1:0] wait_q;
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

  // The entry words may issue with the report, so the entry waits OBS_ENTRY_DELAY cycles after
  // done for their writes while the next job runs. The axis and age are taken at done. An entry
  // whose axis is disabled in any cycle from the issue up to the cycle before obs.valid is dropped,
  // because a restarted resolver slot would otherwise take it as its first update.
  assign age_sum = AGE_SUM_W'(age_i) + AGE_SUM_W'(cycles_i) + AGE_SUM_W'(OBS_ENTRY_DELAY + 1);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      dropped_q <= 1'b0;
      wait_q  <= '0;
      axis_q  <= '0;
      age_q   <= '0;
    end else begin
      valid_q <= wait_q == OBS_WAIT_W'(1);
      if (entry_i) begin
        wait_q <= OBS_WAIT_W'(OBS_ENTRY_DELAY - 1);
        dropped_q <= disabled_i;
        axis_q <= axis_i;
        age_q  <= age_sum[AGE_SUM_W-1] ? '1 : age_sum[OBS_AGE_W-1:0];
      end else if (wait_q != '0) begin
        wait_q <= wait_q - 1'b1;
        dropped_q <= dropped_q || !axis_enable_i[axis_q];
      end
    end
  end

  // keeps the datapath clock running up to the entry
  assign pending_o = wait_q != '0 || valid_q;

  // The entry words write the turned-back emf straight into the entry registers. They change a
  // few cycles ahead of obs.valid, which the resolver unit ignores.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      alpha_q <= '0;
      beta_q  <= '0;
    end else if (write_i) begin
      if (dst_i == SRC_OBS_OUT_A) begin
        alpha_q <= result_i;
      end
      if (dst_i == SRC_OBS_OUT_B) begin
        beta_q <= result_i;
      end
    end
  end

  assign obs.valid = valid_q && !dropped_q;
  assign obs.axis = axis_q;
  assign obs.e_alpha = alpha_q;
  assign obs.e_beta = beta_q;
  assign obs.age = age_q;

endmodule
