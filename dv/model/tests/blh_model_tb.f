-f dv/model/blh_model.f
dv/model/tests/blh_model_tb.sv
