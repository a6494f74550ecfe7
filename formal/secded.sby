[options]
mode prove

[engines]
abc pdr

[script]
read_slang -G DATA_W=81 --top ij2_secded_prop ij2_secded_enc.v ij2_secded_dec.v ij2_secded_prop.sv
prep -top ij2_secded_prop

[files]
rtl/ij2_secded_enc.v
rtl/ij2_secded_dec.v
formal/ij2_secded_prop.sv
