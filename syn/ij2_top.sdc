# Iisalmi-J2K timing constraints (units of the ASAP7 libraries: ps)

set clk_period 2222
create_clock -name clk -period $clk_period [get_ports clk]

# Hold checks launch and capture on the same edge, so clock jitter cancels there and only a
# small skew margin is kept. A 50 ps hold margin made every flop need delay buffers.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# Port budgets: the peers of every port are flops on this clock tree, so the budgets are given on
# a virtual clock that the layout aligns with the tree. Against the ideal clock, every input path
# needed the whole tree latency in hold buffers, which then cost setup time.
# The data inputs are every input but the clock and the reset, rather than a list of top-level
# names, because the layout also takes each unit alone from this file.
create_clock -name clk_io -period $clk_period
set_clock_uncertainty -setup 50 [get_clocks clk_io]
set_clock_uncertainty -hold 10 [get_clocks clk_io]
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst_n"} {
    lappend data_inputs $port
  }
}

# Budgets of the block's own ports
set_input_delay -clock clk_io -max 600 $data_inputs
set_input_delay -clock clk_io -min 50 $data_inputs
set_output_delay -clock clk_io -max 600 [all_outputs]
set_output_delay -clock clk_io -min 50 [all_outputs]

# A unit taken alone gets the budgets of the table below at every port that faces another unit.
# The value is the maximum delay outside the unit, and at each border the two values sum to at
# least the period, so the two layouts together leave at least the 50 ps of setup uncertainty
# for the wire between the pins. Where a unit passes a signal from an input to an output in the
# same cycle, its two values leave the path through it at least its own logic. Ports that face
# a port stage of the top or the block's edge keep the budgets above.
set unit_budgets {
  ij2_regs {
    cfg_frame 1560 cfg_glb 1600 pix_sof_req 890 regs_sof_grant 1290 regs_sof_bank 1340
    regs_abort 1290 regs_fence_clear 1360 disp_fenced 1410 ev_valid 730 ev_ready 970
    ev_data 1330 cor_pulse 950
  }
  ij2_pix {
    cfg_frame 830 cfg_glb 710 pix_sof_req 1340 regs_sof_grant 940 regs_sof_bank 900
    regs_abort 940 pix_row_valid 1310 pix_row_ready 1200 pix_row_data 1220
    dwt_strel_valid 1090 dwt_strel_data 1120 mem_aw_valid 1410 mem_aw_ready 600
    mem_aw_addr 1050 mem_aw_len 990 mem_w_valid 1260 mem_w_ready 1240 mem_w_data 710
    mem_w_strb 1260 mem_w_last 600 mem_b_valid 690 mem_b_err 710 cor 1340
  }
  ij2_dwt {
    cfg_frame 900 cfg_glb 800 pix_row_valid 920 pix_row_ready 1030 pix_row_data 1010
    dwt_strel_valid 1140 dwt_strel_data 1120 cs_slot_free 970 dwt_cs_valid 1270
    dwt_cs_ready 1100 dwt_cs_data 1000 mem_ar_valid 1340 mem_ar_ready 840 mem_ar_addr 1060
    mem_ar_len 890 mem_r_valid 670 mem_r_data 710 mem_r_last 880 mem_r_err 650 ev_valid 1500
    ev_ready 1260 ev_data 1200 cor 1350
  }
  ij2_cstore {
    cfg_frame 1000 cfg_glb 690 dwt_cs_valid 960 dwt_cs_ready 1130 dwt_cs_data 1230
    cst_desc_valid 1170 cst_desc_ready 1090 cst_desc_data 990 mem_aw_valid 1280
    mem_aw_ready 990 mem_aw_addr 640 mem_aw_len 660 mem_w_valid 1070 mem_w_ready 1360
    mem_w_data 460 mem_w_strb 560 mem_w_last 450 mem_b_valid 750 mem_b_err 1040
    ev_valid 1540 ev_ready 1260 ev_data 1410 cor 1310
  }
  ij2_disp {
    cfg_frame 1350 cfg_glb 770 cst_desc_valid 1060 cst_desc_ready 1140 cst_desc_data 1240
    disp_job_valid 1280 eng_job_ready 800 disp_job_data 1040 eng_res_valid 720
    eng_res_data 670 eng_start_valid 760 eng_start_id 710 disp_kill_valid 1160
    disp_kill_id 1170 disp_ret_valid 1460 disp_ret_ready 810 disp_ret_data 1220
    cs_reenc_valid 1180 cs_reenc_ready 1290 cs_reenc_data 1140 disp_reenc_done 1080
    regs_fence_clear 870 disp_fenced 830 ev_valid 1530 ev_ready 1260 ev_data 1370 cor 1290
    mem_vote_err 1010
  }
  ij2_engine {
    cfg_frame 1110 cfg_glb 650 job_valid 950 job_ready 1430 job_data 1190 res_valid 1520
    res_data 1560 start_valid 1470 start_id 1520 kill_valid 1070 kill_id 1060
    mem_ar_valid 1150 mem_ar_ready 890 mem_ar_addr 630 mem_ar_len 590 mem_r_valid 830
    mem_r_data 1140 mem_r_last 1230 mem_r_err 1190 mem_aw_valid 1290 mem_aw_ready 840
    mem_aw_addr 1130 mem_aw_len 920 mem_w_valid 1070 mem_w_ready 1180 mem_w_data 740
    mem_w_strb 840 mem_w_last 780 mem_b_valid 1040 mem_b_err 1170 ev_valid 1500
    ev_ready 1260 ev_data 920 cor 1320
  }
  ij2_pcrd {
    cfg_frame 670 cfg_glb 730 disp_ret_valid 770 disp_ret_ready 1420 disp_ret_data 1010
    cs_reenc_valid 1090 cs_reenc_ready 940 cs_reenc_data 1140 cs_zero_valid 910
    cs_zero_ready 670 cs_zero_data 1400 pcrd_zero_done 420 cs_realloc_valid 870
    cs_realloc_ready 720 cs_realloc_data 1010 pcrd_tile_valid 1350 pcrd_tile_ready 1490
    pcrd_tile_data 1670 t2_size_valid 730 t2_size_bytes 1070 mem_ar_valid 1080
    mem_ar_ready 820 mem_ar_addr 650 mem_ar_len 680 mem_r_valid 670 mem_r_data 660
    mem_r_last 1000 mem_r_err 700 mem_aw_valid 1040 mem_aw_ready 800 mem_aw_addr 500
    mem_aw_len 520 mem_w_valid 1120 mem_w_ready 1080 mem_w_data 1060 mem_w_strb 1260
    mem_w_last 930 mem_b_valid 540 mem_b_err 570 ev_valid 1500 ev_ready 1260 ev_data 900
    cor 1390 cs_free_valid 1000 cs_free_slot 1000 pcrd_void_list 1500
  }
  ij2_t2 {
    cfg_frame 870 cfg_glb 750 pcrd_tile_valid 1210 pcrd_tile_ready 1230 pcrd_tile_data 1215
    replay_valid 1210 replay_slot 1110 t2_size_valid 1500 t2_size_bytes 1160
    t2_tk_valid 1010 t2_tk_ready 1640 t2_tk_data 995 mem_ar_valid 1110 mem_ar_ready 760
    mem_ar_addr 720 mem_ar_len 710 mem_r_valid 700 mem_r_data 650 mem_r_last 870
    mem_r_err 770 mem_aw_valid 1220 mem_aw_ready 900 mem_aw_addr 740 mem_aw_len 1220
    mem_w_valid 980 mem_w_ready 1280 mem_w_data 760 mem_w_strb 1260 mem_w_last 1120
    mem_b_valid 840 mem_b_err 820 ev_valid 1500 ev_ready 1260 ev_data 920 cor 1310
    pcrd_void_list 800
  }
  ij2_cs {
    cfg_frame 680 cfg_glb 690 t2_tk_valid 1230 t2_tk_ready 590 t2_tk_data 1235
    pcrd_tile_valid 880 pcrd_tile_ready 740 pcrd_tile_data 560 t2_tile_valid 1020
    t2_tile_ready 1000 t2_tile_data 1015 cs_slot_free 1260 cs_reenc_valid 1140
    cs_reenc_ready 1040 cs_reenc_data 1100 disp_reenc_done 1150 cs_zero_valid 1320
    cs_zero_ready 1560 cs_zero_data 830 pcrd_zero_done 1820 t2_replay_valid 1020
    t2_replay_slot 1120 cs_realloc_valid 1360 cs_realloc_ready 1510 cs_realloc_data 1220
    mem_ar_valid 1020 mem_ar_ready 920 mem_ar_addr 1120 mem_ar_len 800 mem_r_valid 730
    mem_r_data 700 mem_r_last 1230 mem_r_err 1040 mem_aw_valid 1230 mem_aw_ready 770
    mem_aw_addr 680 mem_aw_len 770 mem_w_valid 1060 mem_w_ready 1140 mem_w_data 640
    mem_w_strb 640 mem_w_last 670 mem_b_valid 860 mem_b_err 840 ev_valid 1500 ev_ready 1260
    ev_data 960 cor 1350 cs_free_slot 1260
  }
  ij2_mem {
    cl_ar_valid 1210 cl_ar_ready 1470 cl_ar_addr 1610 cl_ar_len 1640 cl_r_valid 1560
    mem_r_data 1580 mem_r_last 1370 mem_r_err 1580 cl_aw_valid 1190 cl_aw_ready 1630
    cl_aw_addr 1730 cl_aw_len 1710 cl_w_valid 1250 cl_w_ready 1160 cl_w_data 1770
    cl_w_strb 1670 cl_w_last 1780 cl_b_valid 1700 mem_b_err 1660 vote_err 1320
  }
}

set design [current_design]
if {![string match ij2_* $design]} {
  set design [get_name $design]
}
if {[dict exists $unit_budgets $design]} {
  foreach {name delay} [dict get $unit_budgets $design] {
    foreach port [get_ports -quiet [list $name "$name\[*\]"]] {
      if {[get_property $port direction] eq "input"} {
        set_input_delay -clock clk_io -max $delay $port
      } else {
        set_output_delay -clock clk_io -max $delay $port
      }
    }
  }

  # Inside the block the receiving unit counts on 10 ps outside it, and the sending unit's
  # output hold check, with 0 ps outside and 10 ps of uncertainty, makes it provide them.
  set unit_inputs {}
  foreach port $data_inputs {
    if {![string match m_cs_t* [get_full_name $port]]} {
      lappend unit_inputs $port
    }
  }
  set unit_outputs {}
  foreach port [all_outputs] {
    if {![string match m_cs_t* [get_full_name $port]]} {
      lappend unit_outputs $port
    }
  }
  set_input_delay -clock clk_io -min 10 $unit_inputs
  set_output_delay -clock clk_io -min 0 $unit_outputs

  # A path from a unit input straight to a unit output holds no flop of the unit, and its hold is
  # met at its two ends: the sending unit provides the 10 ps that the receiving unit counts on,
  # and the path through needs none of its own. Its hold check here would only weigh the early
  # port clock arrival against the late one, so it is cut. Its setup stays timed.
  set_false_path -hold -from $unit_inputs -to $unit_outputs
}

# Reset budgets
set_input_delay -clock clk_io -max 600 [get_ports rst_n]
set_input_delay -clock clk_io -min 50 [get_ports rst_n]

# At the top level the port reset reaches only the synchronizer, whose first flop is allowed to
# go metastable, so it is cut there. A unit taken alone has no synchronizer, and its rst_n port
# keeps its budgets.
if {[llength [get_cells -quiet -hierarchical *u_rst_sync*]] > 0} {
  set_false_path -from [get_ports rst_n]
}

# Before placement the reset is one unbuffered net to every flop, so its recovery to the
# asynchronous pins is no logic path to pipeline. Synthesis sets IJ2_BEFORE_PLACEMENT and leaves
# these checks out, and the layout times them on the buffered tree. Uses of the reset as data,
# such as ready outputs held low in reset, stay timed.
if {[info exists ::env(IJ2_BEFORE_PLACEMENT)]} {
  set_false_path -to [all_registers -async_pins]
}

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# Keep the three copies of every voted register, because they share D, clock and reset and
# would otherwise be merged, leaving the voter a wire.
set_dont_touch [get_cells -hierarchical *copy_a_q*]
set_dont_touch [get_cells -hierarchical *copy_b_q*]
set_dont_touch [get_cells -hierarchical *copy_c_q*]
