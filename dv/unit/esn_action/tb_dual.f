+define+ESN_BUILD_SMALL
+define+ESN_BUILD_DUAL
rtl/esn_pkg.sv
rtl/mem/esn_reset_sync.sv
rtl/mem/esn_ram_flops.sv
rtl/mem/esn_ram_row.sv
rtl/mem/esn_ram_tile.sv
rtl/mem/esn_ram_sp.sv
-f rtl/mem/sim/models.f
rtl/esn_report_pick.sv
rtl/esn_action_count.sv
rtl/esn_action.sv
dv/checkers/esn_report_pick_checker.sv
dv/checkers/esn_action_count_checker.sv
dv/checkers/esn_action_checker.sv
dv/unit/esn_action/tb_esn_action.sv
