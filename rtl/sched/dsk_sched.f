rtl/sched/dsk_sched_keys.sv
rtl/sched/dsk_sched_cluster.sv
rtl/sched/dsk_sched.sv
