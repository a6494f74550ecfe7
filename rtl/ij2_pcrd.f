+incdir+rtl/include
-f rtl/ij2_prims.f
rtl/ij2_pcrd_port.v
rtl/ij2_pcrd_void.v
rtl/ij2_pcrd_ret.v
rtl/ij2_pcrd_hull_rd.v
rtl/ij2_pcrd_hull_wr.v
rtl/ij2_pcrd_hull_stack.v
rtl/ij2_pcrd_hull_out.v
rtl/ij2_pcrd_hull.v
rtl/ij2_pcrd_hull_slope.v
rtl/ij2_pcrd_hull_weight.v
rtl/ij2_pcrd_pass_sum.v
rtl/ij2_pcrd_pass_rec.v
rtl/ij2_pcrd_bin.v
rtl/ij2_pcrd_hist.v
rtl/ij2_pcrd_fill.v
rtl/ij2_pcrd_pass.v
rtl/ij2_pcrd_locate.v
rtl/ij2_pcrd_alloc_tile.v
rtl/ij2_pcrd_alloc_ev.v
rtl/ij2_pcrd_alloc_run.v
rtl/ij2_pcrd_alloc_judge.v
rtl/ij2_pcrd_alloc.v
rtl/ij2_pcrd.v
