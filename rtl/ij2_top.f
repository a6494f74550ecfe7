+incdir+rtl/include
rtl/ij2_rst_sync.v
rtl/ij2_live.v
rtl/ij2_event_queue.v
rtl/ij2_vote_bit.v
rtl/ij2_vote_word.v
rtl/ij2_fifo.v
rtl/ij2_fifo_vote.v
rtl/ij2_reg_slice.v
rtl/ij2_crc32.v
rtl/ij2_secded_enc.v
rtl/ij2_secded_dec.v
rtl/ij2_ram_sp.v
rtl/ij2_ram_secded.v
rtl/ij2_port_slice.v
rtl/ij2_band_geom.v
rtl/ij2_regs_vote.v
rtl/ij2_regs_cfg.v
rtl/ij2_regs_frame.v
rtl/ij2_regs_log.v
rtl/ij2_regs.v
rtl/ij2_pix_lane.v
rtl/ij2_pix_issue.v
rtl/ij2_pix_wr.v
rtl/ij2_pix.v
rtl/ij2_dwt_kind.v
rtl/ij2_dwt_lift.v
rtl/ij2_dwt_lift97.v
rtl/ij2_dwt_stage.v
rtl/ij2_dwt_sched.v
rtl/ij2_dwt_vert.v
rtl/ij2_dwt_rowbuf.v
rtl/ij2_dwt_horz.v
rtl/ij2_dwt.v
rtl/ij2_cstore_roi.v
rtl/ij2_cstore_quant.v
rtl/ij2_cstore_tile.v
rtl/ij2_cstore_sum.v
rtl/ij2_cstore_wr.v
rtl/ij2_cstore.v
rtl/ij2_disp_rob.v
rtl/ij2_disp_timer.v
rtl/ij2_disp_fence.v
rtl/ij2_disp_events.v
rtl/ij2_disp_outcome.v
rtl/ij2_disp_queue.v
rtl/ij2_disp_slots.v
rtl/ij2_disp.v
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
rtl/ij2_pcrd_port.v
rtl/ij2_pcrd_void.v
rtl/ij2_pcrd_ret.v
rtl/ij2_pcrd_hull_rd.v
rtl/ij2_pcrd_hull_wr.v
rtl/ij2_pcrd_hull_stack.v
rtl/ij2_pcrd_hull_out.v
rtl/ij2_pcrd_hull.v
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
rtl/ij2_mem_arb.v
rtl/ij2_mem_slice.v
rtl/ij2_mem_req.v
rtl/ij2_mem_rd.v
rtl/ij2_mem_wr.v
rtl/ij2_mem.v
rtl/ij2_dwt_stage_return.v
rtl/ij2_dwt_stage_unpack.v
rtl/ij2_cstore_blk.v
rtl/ij2_cstore_seg.v
rtl/ij2_pcrd_hull_slope.v
rtl/ij2_pcrd_hull_weight.v
rtl/ij2_top.v
