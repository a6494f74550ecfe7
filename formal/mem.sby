[tasks]
credits
routing
requests
beats

[options]
mode prove

[engines]
abc pdr

[script]
credits: read_slang -DCHECK_CREDITS --top ij2_mem_prop -f rtl/ij2_mem.f ij2_fv_queue.sv ij2_mem_prop.sv
routing: read_slang -DCHECK_ROUTING --top ij2_mem_prop -f rtl/ij2_mem.f ij2_fv_queue.sv ij2_mem_prop.sv
requests: read_slang -DCHECK_REQUESTS --top ij2_mem_prop -f rtl/ij2_mem.f ij2_fv_queue.sv ij2_mem_prop.sv
beats: read_slang -DCHECK_BEATS --top ij2_mem_prop -f rtl/ij2_mem.f ij2_fv_queue.sv ij2_mem_prop.sv
prep -top ij2_mem_prop
techmap t:$shiftx t:$bmux
setundef -anyseq

[files]
rtl
formal/ij2_fv_queue.sv
formal/ij2_mem_prop.sv
