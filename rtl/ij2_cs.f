+incdir+rtl/include
-f rtl/ij2_prims.f
rtl/ij2_cs_hdr.v
rtl/ij2_cs_wr.v
rtl/ij2_cs_rd.v
rtl/ij2_cs_out.v
rtl/ij2_cs_pad.v
rtl/ij2_cs_body.v
rtl/ij2_cs_pack.v
rtl/ij2_cs_reenc.v
rtl/ij2_cs_park.v
rtl/ij2_cs_rebuild.v
rtl/ij2_cs_event.v
rtl/ij2_cs_feed.v
rtl/ij2_cs_tile.v
rtl/ij2_cs_back.v
rtl/ij2_cs_seq.v
rtl/ij2_cs_recovery.v
rtl/ij2_cs.v
