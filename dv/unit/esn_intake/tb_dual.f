+define+ESN_BUILD_SMALL
+define+ESN_BUILD_DUAL
rtl/esn_pkg.sv
rtl/esn_intake.sv
dv/checkers/esn_intake_checker.sv
dv/checkers/esn_intake_mirror_checker.sv
dv/unit/esn_intake/tb_esn_intake.sv
