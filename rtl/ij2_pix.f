+incdir+rtl/include
rtl/ij2_live.v
rtl/ij2_fifo.v
rtl/ij2_fifo_vote.v
rtl/ij2_reg_slice.v
rtl/ij2_vote_bit.v
rtl/ij2_secded_enc.v
rtl/ij2_secded_dec.v
rtl/ij2_pix_lane.v
rtl/ij2_pix_issue.v
rtl/ij2_pix_wr.v
rtl/ij2_pix.v
