+incdir+dv/unit
-f rtl/common/common.f
-f rtl/servo/servo.f
-f dv/model/model.f
dv/tb/nrc_channel_pkg.sv
dv/unit/servo/tb_servo.sv
