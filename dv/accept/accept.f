-f dv/tb/top.f
dv/accept/ij2_acc_probe.sv
dv/accept/ij2_acc_alloc.sv
