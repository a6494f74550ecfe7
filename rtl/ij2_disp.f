+incdir+rtl/include
rtl/ij2_live.v
rtl/ij2_vote_word.v
rtl/ij2_ram_sp.v
rtl/macros/fakeram7_2048x39.v
rtl/macros/fakeram7_256x256.v
rtl/macros/fakeram7_256x34.v
rtl/macros/fakeram7_256x32.v
rtl/macros/fakeram7_128x64.v
rtl/macros/fakeram7_64x28.v
rtl/macros/fakeram7_64x25.v
rtl/macros/fakeram7_64x21.v
rtl/ij2_vote_bit.v
rtl/ij2_secded_enc.v
rtl/ij2_secded_dec.v
rtl/ij2_disp_rob.v
rtl/ij2_disp_timer.v
rtl/ij2_disp_fence.v
rtl/ij2_disp_events.v
rtl/ij2_disp_outcome.v
rtl/ij2_disp_queue.v
rtl/ij2_disp_slots.v
rtl/ij2_disp.v
