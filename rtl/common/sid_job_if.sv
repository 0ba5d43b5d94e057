interface sid_job_if;
  import sid_pkg::*;

  logic issue;
  sid_job_kind_e kind;
  logic [AXIS_W-1:0] axis;
  sid_law_e law;
  logic init;
  logic hold;
  logic restart;
  logic coef_bank;
  logic [PREP_CHUNK_W-1:0] chunk;
  logic prep_active;
  sid_sample_t sample[CH_PER_AXIS];
  sid_trig_t sin_park;
  sid_trig_t cos_park;
  sid_trig_t sin_out;
  sid_trig_t cos_out;
  sid_omega_t omega;
  sid_q15_t id_ref;
  sid_q15_t iq_ref;

  // observer of a sensorless axis
  logic observe;
  logic reseed;
  sid_omega_t omega_obs;
  logic [OBS_AGE_W-1:0] age;
  sid_period_t ontime_obs[NUM_LEGS];

  logic busy;
  logic done;

  modport sched(
      output issue, kind, axis, law, init, hold, restart, coef_bank, chunk, prep_active, sample, sin_park, cos_park, sin_out, cos_out,
      output omega, id_ref, iq_ref, observe, reseed, omega_obs, age, ontime_obs,
      input busy, done
  );
  modport dp(
      input issue, kind, axis, law, init, hold, restart, coef_bank, chunk, prep_active, sample, sin_park, cos_park, sin_out, cos_out,
      input omega, id_ref, iq_ref, observe, reseed, omega_obs, age, ontime_obs,
      output busy, done
  );

endinterface
