[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top ij2_reg_slice_prop ij2_live.v ij2_reg_slice.v ij2_vote_bit.v ij2_secded_enc.v ij2_secded_dec.v ij2_fv_queue.sv ij2_reg_slice_prop.sv
prep -top ij2_reg_slice_prop

[files]
rtl/ij2_live.v
rtl/ij2_reg_slice.v
rtl/ij2_vote_bit.v
rtl/ij2_secded_enc.v
rtl/ij2_secded_dec.v
formal/ij2_fv_queue.sv
formal/ij2_reg_slice_prop.sv
