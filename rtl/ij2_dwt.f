+incdir+rtl/include
rtl/ij2_live.v
rtl/ij2_fifo.v
rtl/ij2_vote_bit.v
rtl/ij2_secded_enc.v
rtl/ij2_secded_dec.v
rtl/ij2_ram_sp.v
rtl/ij2_ram_secded.v
rtl/macros/fakeram7_2048x39.v
rtl/macros/fakeram7_256x256.v
rtl/macros/fakeram7_256x34.v
rtl/macros/fakeram7_256x32.v
rtl/macros/fakeram7_128x64.v
rtl/macros/fakeram7_64x28.v
rtl/macros/fakeram7_64x25.v
rtl/macros/fakeram7_64x21.v
rtl/ij2_dwt_kind.v
rtl/ij2_dwt_lift.v
rtl/ij2_dwt_lift97.v
rtl/ij2_dwt_stage.v
rtl/ij2_dwt_stage_return.v
rtl/ij2_dwt_stage_unpack.v
rtl/ij2_dwt_sched.v
rtl/ij2_dwt_vert.v
rtl/ij2_dwt_rowbuf.v
rtl/ij2_dwt_horz.v
rtl/ij2_dwt.v
