+incdir+rtl
+incdir+dv/unit
rtl/mbp_pkg.sv
rtl/mbp_mpt_ulist.sv
rtl/mbp_mpt.sv
dv/unit/mpt/tb_mpt.sv
