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
credits: read_slang -DCHECK_CREDITS --top ij2_mem_prop -I include ij2_fifo.v ij2_vote_bit.v ij2_reg_slice.v ij2_mem_arb.v ij2_mem_rd.v ij2_mem_wr.v ij2_mem.v ij2_fv_queue.sv ij2_mem_prop.sv
routing: read_slang -DCHECK_ROUTING --top ij2_mem_prop -I include ij2_fifo.v ij2_vote_bit.v ij2_reg_slice.v ij2_mem_arb.v ij2_mem_rd.v ij2_mem_wr.v ij2_mem.v ij2_fv_queue.sv ij2_mem_prop.sv
requests: read_slang -DCHECK_REQUESTS --top ij2_mem_prop -I include ij2_fifo.v ij2_vote_bit.v ij2_reg_slice.v ij2_mem_arb.v ij2_mem_rd.v ij2_mem_wr.v ij2_mem.v ij2_fv_queue.sv ij2_mem_prop.sv
beats: read_slang -DCHECK_BEATS --top ij2_mem_prop -I include ij2_fifo.v ij2_vote_bit.v ij2_reg_slice.v ij2_mem_arb.v ij2_mem_rd.v ij2_mem_wr.v ij2_mem.v ij2_fv_queue.sv ij2_mem_prop.sv
prep -top ij2_mem_prop

[files]
rtl/ij2_fifo.v
rtl/ij2_vote_bit.v
rtl/ij2_reg_slice.v
rtl/ij2_mem_arb.v
rtl/ij2_mem_rd.v
rtl/ij2_mem_wr.v
rtl/ij2_mem.v
formal/ij2_fv_queue.sv
formal/ij2_mem_prop.sv
