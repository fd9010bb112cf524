+incdir+dv/unit
dv/tb/nrc_channel_pkg.sv
dv/unit/channel/tb_channel.sv
