rtl/acc/dsk_acc_wbb.sv
rtl/acc/dsk_acc_cluster.sv
rtl/acc/dsk_acc.sv
