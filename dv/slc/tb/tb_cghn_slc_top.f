-f rtl/slc/cghn_slc_sim.f
+incdir+dv/slc/tb
dv/slc/tb/cghn_slc_tb_pkg.sv
dv/slc/tb/cghn_slc_ref_model.sv
dv/slc/tb/cghn_slc_axi_master.sv
dv/slc/tb/cghn_slc_axi_mem.sv
dv/slc/tb/cghn_slc_apb_driver.sv
dv/slc/tb/cghn_slc_tb_checker.sv
dv/slc/tb/tb_cghn_slc_top.sv
