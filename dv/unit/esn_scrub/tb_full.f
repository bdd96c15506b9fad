rtl/esn_pkg.sv
rtl/esn_report_pick.sv
rtl/esn_scrub.sv
dv/checkers/esn_report_pick_checker.sv
dv/checkers/esn_scrub_checker.sv
dv/unit/esn_scrub/tb_esn_scrub.sv
