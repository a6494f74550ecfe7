+incdir+rtl/include
-f rtl/ij2_prims.f
rtl/ij2_mem_arb.v
rtl/ij2_mem_slice.v
rtl/ij2_mem_req.v
rtl/ij2_mem_rd.v
rtl/ij2_mem_wr.v
rtl/ij2_mem.v
