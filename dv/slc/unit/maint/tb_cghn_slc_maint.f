+incdir+rtl/slc/assert
rtl/slc/cghn_slc_pkg.sv
rtl/slc/cghn_slc_maint.sv
rtl/slc/cghn_slc_reg_log.sv
rtl/slc/cghn_slc_reg_part.sv
rtl/slc/cghn_slc_regs.sv
rtl/slc/assert/cghn_slc_maint_chk.sv
rtl/slc/assert/cghn_slc_regs_chk.sv
rtl/slc/assert/cghn_slc_ctrl_bind.sv
dv/slc/unit/maint/tb_cghn_slc_maint.sv
