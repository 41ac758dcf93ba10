+incdir+dv/model
+incdir+dv/tests
dv/model/ptr_model_pkg.sv
dv/model/ptr_scoreboard_pkg.sv
dv/env/ptr_tb_ctrl_if.sv
dv/env/ptr_tb_stream_if.sv
dv/env/ptr_tb_report_if.sv
dv/env/ptr_tb_csr_if.sv
dv/env/ptr_tb_audit_if.sv
dv/env/ptr_tb_md_if.sv
dv/env/ptr_env_pkg.sv
dv/tests/ptr_tests_pkg.sv
dv/tb/ptr_tb.sv
