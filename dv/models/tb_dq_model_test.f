-f dv/models.f
dv/models/tb_dq_model_test.sv
