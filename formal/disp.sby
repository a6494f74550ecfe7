[tasks]
ownership default
order default
retire default
progress default
reach

[options]
ownership: mode bmc
ownership: depth 9
order: mode bmc
order: depth 6
retire: mode prove
retire: depth 1
progress: mode prove
progress: depth 1
reach: mode cover
reach: depth 12

[engines]
smtbmc yices

[script]
ownership: read_slang -DCHECK_OWNERSHIP --top ij2_disp_prop -f rtl/ij2_disp.f ij2_fv_queue.sv ij2_disp_prop.sv
order: read_slang -DCHECK_ORDER --top ij2_disp_prop -f rtl/ij2_disp.f ij2_fv_queue.sv ij2_disp_prop.sv
retire: read_slang -DCHECK_RETIRE --top ij2_disp_prop -f rtl/ij2_disp.f ij2_fv_queue.sv ij2_disp_prop.sv
progress: read_slang -DCHECK_PROGRESS --top ij2_disp_prop -f rtl/ij2_disp.f ij2_fv_queue.sv ij2_disp_prop.sv
reach: read_slang -DCOVER --top ij2_disp_prop -f rtl/ij2_disp.f ij2_fv_queue.sv ij2_disp_prop.sv
prep -top ij2_disp_prop
cutpoint ij2_disp_prop/w:u_dut.u_slots.expired_q
select -assert-count 16 t:$anyseq

[files]
rtl
formal/ij2_fv_queue.sv
formal/ij2_disp_prop.sv
