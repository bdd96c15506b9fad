rtl/esn_pkg.sv
rtl/esn_report_pick.sv
rtl/esn_resolve_lane.sv
rtl/esn_resolve.sv
dv/checkers/esn_report_pick_checker.sv
dv/checkers/esn_resolve_checker.sv
dv/checkers/esn_resolve_mirror_checker.sv
dv/unit/esn_resolve/tb_esn_resolve.sv
