rtl/sched/dsk_sched_keys.sv
rtl/sched/dsk_sched_index.sv
rtl/sched/dsk_sched_mirror.sv
rtl/sched/dsk_sched_resident.sv
rtl/sched/dsk_sched_cluster.sv
rtl/sched/dsk_sched.sv
