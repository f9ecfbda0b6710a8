+incdir+rtl
rtl/mbp_pkg.sv
rtl/mbp_ram_1rw.sv
rtl/mbp_tage_table.sv
rtl/mbp_tage.sv
