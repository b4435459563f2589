+incdir+rtl/slc/assert
rtl/slc/assert/cghn_slc_data_chk.sv
rtl/slc/assert/cghn_slc_ing_chk.sv
rtl/slc/assert/cghn_slc_lbuf_chk.sv
rtl/slc/assert/cghn_slc_maint_chk.sv
rtl/slc/assert/cghn_slc_mem_chk.sv
rtl/slc/assert/cghn_slc_mem_formal_sva.sv
rtl/slc/assert/cghn_slc_regs_chk.sv
rtl/slc/assert/cghn_slc_rsp_chk.sv
rtl/slc/assert/cghn_slc_tag_chk.sv
rtl/slc/assert/cghn_slc_tracker_chk.sv
rtl/slc/assert/cghn_slc_tracker_formal_sva.sv
rtl/slc/assert/cghn_slc_ctrl_bind.sv
rtl/slc/assert/cghn_slc_edge_bind.sv
rtl/slc/assert/cghn_slc_mem_bind.sv
rtl/slc/assert/cghn_slc_tag_bind.sv
rtl/slc/assert/cghn_slc_tracker_bind.sv
rtl/slc/assert/cghn_slc_formal_bind.sv
