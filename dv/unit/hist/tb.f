+incdir+rtl
+incdir+dv/unit
rtl/mbp_pkg.sv
rtl/mbp_hist_fold.sv
rtl/mbp_hist.sv
dv/unit/hist/tb_hist.sv
