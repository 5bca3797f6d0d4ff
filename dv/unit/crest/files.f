rtl/tbx_pkg.sv
rtl/tbx_split_tree.sv
rtl/tbx_crest.sv
dv/unit/tb_unit_pkg.sv
dv/unit/tb_watchdog.sv
dv/unit/crest/tb_crest.sv
