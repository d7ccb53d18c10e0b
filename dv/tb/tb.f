+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/tests
dv/tb/lt_tb_pkg.sv
dv/tb/lt_tb_channel_check.sv
dv/tb/lt_l1_model.sv
dv/tb/lt_home_model.sv
dv/tb/lt_tb.sv
dv/tb/lt_tb_cov.sv
