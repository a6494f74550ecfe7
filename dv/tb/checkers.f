+incdir+rtl/include
+incdir+dv/tb
dv/tb/ij2_tb_pkg.sv
dv/tb/ij2_tb_sink.sv
dv/tb/ij2_tb_chk_retire.sv
dv/tb/ij2_tb_chk_codeword.sv
dv/tb/tb_checkers.sv
