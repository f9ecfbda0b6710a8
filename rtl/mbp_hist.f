+incdir+rtl
rtl/mbp_pkg.sv
rtl/mbp_hist_fold.sv
rtl/mbp_hist.sv
