+incdir+rtl/include
rtl/ij2_live.v
rtl/ij2_vote_bit.v
rtl/ij2_vote_word.v
rtl/ij2_secded_enc.v
rtl/ij2_secded_dec.v
rtl/ij2_regs_vote.v
rtl/ij2_regs_cfg.v
rtl/ij2_regs_frame.v
rtl/ij2_regs_log.v
rtl/ij2_regs.v
