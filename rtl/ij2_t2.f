+incdir+rtl/include
-f rtl/ij2_prims.f
rtl/ij2_band_geom.v
rtl/ij2_t2_rec.v
rtl/ij2_t2_hdr.v
rtl/ij2_t2_code.v
rtl/ij2_t2_seg.v
rtl/ij2_t2_close.v
rtl/ij2_t2_size.v
rtl/ij2_t2_event.v
rtl/ij2_t2_locate.v
rtl/ij2_t2_items.v
rtl/ij2_t2_tree.v
rtl/ij2_t2_regs.v
rtl/ij2_t2_header.v
rtl/ij2_t2_store.v
rtl/ij2_t2_seq.v
rtl/ij2_t2_packet.v
rtl/ij2_t2.v
