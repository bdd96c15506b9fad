rtl/esn_pkg.sv
rtl/esn_report_pick.sv
rtl/esn_vmap.sv
dv/checkers/esn_report_pick_checker.sv
dv/checkers/esn_vmap_checker.sv
dv/unit/esn_vmap/tb_esn_vmap.sv
