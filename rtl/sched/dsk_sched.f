rtl/sched/dsk_sched_keys.sv
rtl/sched/dsk_sched_banks.sv
rtl/sched/dsk_sched_index.sv
rtl/sched/dsk_sched_open.sv
rtl/sched/dsk_sched_resident.sv
rtl/sched/dsk_sched_cluster.sv
rtl/sched/dsk_sched.sv
