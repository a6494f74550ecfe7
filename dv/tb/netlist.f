+define+IJ2_TB_NETLIST
rtl/macros/fakeram7_2048x39.v
rtl/macros/fakeram7_256x256.v
rtl/macros/fakeram7_256x34.v
rtl/macros/fakeram7_256x32.v
rtl/macros/fakeram7_128x64.v
rtl/macros/fakeram7_64x28.v
rtl/macros/fakeram7_64x25.v
rtl/macros/fakeram7_64x21.v
-f dv/tb/tb_common.f
dv/common/ij2_axi_mem.sv
dv/common/ij2_axi_chk.sv
dv/tb/ij2_tb_chk_areas.sv
dv/tb/tb_top.sv
dv/netlist/ij2_netlist_stop.sv
