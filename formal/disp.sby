[tasks]
ownership
order
progress

[options]
mode bmc
ownership: depth 5
order: depth 10
progress: depth 12

[engines]
smtbmc yices

[script]
ownership: read_slang -DCHECK_OWNERSHIP --top ij2_disp_prop -f rtl/ij2_disp.f ij2_fv_queue.sv ij2_disp_prop.sv
order: read_slang -DCHECK_ORDER --top ij2_disp_prop -f rtl/ij2_disp.f ij2_fv_queue.sv ij2_disp_prop.sv
progress: read_slang -DCHECK_PROGRESS --top ij2_disp_prop -f rtl/ij2_disp.f ij2_fv_queue.sv ij2_disp_prop.sv
prep -top ij2_disp_prop
cutpoint ij2_disp_prop/w:u_dut.u_slots.expired_q
select -assert-count 1 t:$anyseq

[files]
rtl
formal/ij2_fv_queue.sv
formal/ij2_disp_prop.sv
