[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top ij2_port_slice_prop ij2_port_slice.v ij2_vote_bit.v ij2_fv_queue.sv ij2_port_slice_prop.sv
prep -top ij2_port_slice_prop

[files]
rtl/ij2_port_slice.v
rtl/ij2_vote_bit.v
formal/ij2_fv_queue.sv
formal/ij2_port_slice_prop.sv
