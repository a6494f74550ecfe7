[tasks]
depth4
depth2
head4
head2

[options]
mode prove

[engines]
abc pdr

[script]
depth4: read_slang -G DEPTH=4 --top ij2_fifo_prop ij2_live.v ij2_fifo.v ij2_vote_bit.v ij2_secded_enc.v ij2_secded_dec.v ij2_fv_queue.sv ij2_fifo_prop.sv
depth2: read_slang -G DEPTH=2 --top ij2_fifo_prop ij2_live.v ij2_fifo.v ij2_vote_bit.v ij2_secded_enc.v ij2_secded_dec.v ij2_fv_queue.sv ij2_fifo_prop.sv
head4: read_slang -G DEPTH=4 -G HEAD_REG=1 --top ij2_fifo_prop ij2_live.v ij2_fifo.v ij2_vote_bit.v ij2_secded_enc.v ij2_secded_dec.v ij2_fv_queue.sv ij2_fifo_prop.sv
head2: read_slang -G DEPTH=2 -G HEAD_REG=1 --top ij2_fifo_prop ij2_live.v ij2_fifo.v ij2_vote_bit.v ij2_secded_enc.v ij2_secded_dec.v ij2_fv_queue.sv ij2_fifo_prop.sv
prep -top ij2_fifo_prop

[files]
rtl/ij2_live.v
rtl/ij2_fifo.v
rtl/ij2_vote_bit.v
rtl/ij2_secded_enc.v
rtl/ij2_secded_dec.v
formal/ij2_fv_queue.sv
formal/ij2_fifo_prop.sv
