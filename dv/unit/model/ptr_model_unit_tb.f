+incdir+dv/model
dv/model/ptr_model_pkg.sv
dv/model/ptr_scoreboard_pkg.sv
dv/unit/model/ptr_model_unit_tb.sv
