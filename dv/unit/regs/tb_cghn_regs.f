rtl/cghn_pkg.sv
rtl/cghn_reg_counter.sv
rtl/cghn_regs.sv
rtl/assert/cghn_regs_chk.sv
dv/unit/regs/tb_cghn_regs.sv
