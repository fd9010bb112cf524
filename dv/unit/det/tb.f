+incdir+dv/unit
-f rtl/common/common.f
-f rtl/det/det.f
-f dv/model/model.f
dv/tb/nrc_channel_pkg.sv
dv/unit/det/tb_det.sv
