+incdir+dv/model
dv/model/nrc_model_pkg.sv
