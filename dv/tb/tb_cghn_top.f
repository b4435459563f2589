-f rtl/cghn_sim.f
+incdir+dv/tb
dv/tb/cghn_tb_pkg.sv
dv/tb/cghn_ref_model.sv
dv/tb/cghn_cluster.sv
dv/tb/cghn_cluster_model.sv
dv/tb/cghn_axi_mem.sv
dv/tb/cghn_apb_driver.sv
dv/tb/cghn_tb_checker.sv
dv/tb/tb_cghn_top.sv
