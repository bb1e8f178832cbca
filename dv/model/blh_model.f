+incdir+dv/model
dv/model/blh_model_pkg.sv
