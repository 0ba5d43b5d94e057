rtl/sched/sid_sched_track.sv
rtl/sched/sid_sched_obs.sv
rtl/sched/sid_sched.sv
