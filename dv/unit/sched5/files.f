dv/unit/sched/sched_tim_ref.sv
dv/unit/sched/sched5_tim_ref.sv
dv/unit/sched/sched_env.sv
dv/unit/sched5/tb_sched5.sv
