-f rtl/bd_l2_reduced.f
-f dv/models/models.f
dv/tlm/bd_tlm_mon.sv
dv/tb/bd_tb_pkg.sv
dv/tb/bd_l1_model.sv
dv/tb/bd_home_model.sv
dv/tb/bd_remote_cluster.sv
dv/tb/bd_fabric_model.sv
dv/tb/bd_tb_tests.sv
dv/tb/bd_tb_top.sv
+test=hit_rdx
