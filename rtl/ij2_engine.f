+incdir+rtl/include
rtl/ij2_live.v
rtl/ij2_vote_bit.v
rtl/ij2_vote_word.v
rtl/ij2_fifo.v
rtl/ij2_crc32.v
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
rtl/ij2_t1cm_load.v
rtl/ij2_t1cm_fetch.v
rtl/ij2_t1cm_win.v
rtl/ij2_t1cm_ctx.v
rtl/ij2_t1cm.v
rtl/ij2_mq_rom.v
rtl/ij2_mq_bout.v
rtl/ij2_mq_rec.v
rtl/ij2_mq_wr.v
rtl/ij2_mq.v
rtl/ij2_engine.v
