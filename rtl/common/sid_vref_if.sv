interface sid_vref_if;
  import sid_pkg::*;

  logic [NUM_AXES-1:0] valid;
  sid_law_e law[NUM_AXES];
  sid_q15_t v_alpha[NUM_AXES];
  sid_q15_t v_beta[NUM_AXES];
  sid_hyst_ref_t i_alpha_ref[NUM_AXES];
  sid_hyst_ref_t i_beta_ref[NUM_AXES];

  modport dp(output valid, law, v_alpha, v_beta, i_alpha_ref, i_beta_ref);
  modport pwm(input valid, law, v_alpha, v_beta);
  modport hyst(input valid, law, i_alpha_ref, i_beta_ref);
  modport sched(input valid);

endinterface
