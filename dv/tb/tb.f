-f rtl/nrc_top.f
-f dv/model/model.f
+incdir+dv/tb
dv/tb/nrc_channel_pkg.sv
dv/tb/nrc_tb_if.sv
dv/tb/nrc_tb_pkg.sv
dv/tb/tb_top.sv
dv/tb/nrc_regs_dpi.c
dv/tb/nrc_tb_exit.cpp
