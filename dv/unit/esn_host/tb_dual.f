+define+ESN_BUILD_SMALL
+define+ESN_BUILD_DUAL
rtl/esn_pkg.sv
rtl/esn_fifo.sv
rtl/esn_report_pick.sv
rtl/esn_host.sv
rtl/esn_scrub.sv
dv/checkers/esn_host_checker.sv
dv/checkers/esn_fifo_mirror_checker.sv
dv/checkers/esn_host_mirror_checker.sv
dv/checkers/esn_report_pick_checker.sv
dv/checkers/esn_scrub_checker.sv
dv/unit/esn_host/tb_esn_host.sv
