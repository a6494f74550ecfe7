-f rtl/ij2_top.f
-y rtl
+libext+.v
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
dv/tb/ij2_tb_chk_codeword.sv
dv/tb/ij2_tb_chk_retire.sv
-f dv/tb/unit_checkers.f
dv/tb/ij2_tb_binds.sv
dv/tb/ij2_tb_upset_head.sv
dv/tb/ij2_tb_probe_realloc.sv
dv/tb/tb_top.sv
