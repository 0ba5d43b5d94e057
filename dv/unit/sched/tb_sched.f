-f rtl/common/sid_common.f
-f rtl/sched/sid_sched.f
-f rtl/sched/sid_sched_sva.f
dv/unit/sched/tb_sched.sv
