+incdir+dv/unit
-f rtl/common/common.f
-f rtl/interp/interp.f
-f dv/model/model.f
dv/tb/nrc_channel_pkg.sv
dv/unit/interp/tb_interp.sv
