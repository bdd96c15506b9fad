+define+ESN_BUILD_SMALL
+define+ESN_BUILD_DUAL
rtl/esn_pkg.sv
rtl/mem/esn_ram_flops.sv
rtl/mem/esn_ram_tile.sv
rtl/mem/esn_ram_row.sv
rtl/mem/esn_ram_sp.sv
-f rtl/mem/sim/models.f
rtl/esn_bvmem_pick.sv
rtl/esn_bvmem_stride.sv
rtl/esn_report_pick.sv
rtl/esn_stride_control.sv
rtl/esn_bvmem.sv
rtl/esn_range.sv
dv/checkers/esn_bvmem_checker.sv
dv/checkers/esn_stride_control_checker.sv
dv/unit/esn_bvmem/tb_esn_bvmem.sv
