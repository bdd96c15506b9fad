+define+ESN_BUILD_SMALL
rtl/esn_pkg.sv
rtl/esn_pfx_pkg.sv
rtl/mem/esn_ram_sp.sv
rtl/mem/esn_ram_flops.sv
rtl/mem/esn_ram_row.sv
rtl/mem/esn_ram_tile.sv
rtl/mem/esn_reset_sync.sv
-f rtl/mem/sim/models.f
rtl/esn_report_pick.sv
rtl/esn_pfx_copies.sv
rtl/esn_pfx.sv
rtl/esn_pfxmgr_cover.sv
rtl/esn_pfxmgr_free.sv
rtl/esn_pfxmgr_label.sv
rtl/esn_pfxmgr_path.sv
rtl/esn_pfxmgr_probe.sv
rtl/esn_pfxmgr_group.sv
rtl/esn_pfxmgr_release.sv
rtl/esn_pfxmgr_move.sv
rtl/esn_pfxmgr_place.sv
rtl/esn_pfxmgr_take.sv
rtl/esn_pfxmgr_count.sv
rtl/esn_pfxmgr_report.sv
rtl/esn_pfxmgr_acquire.sv
rtl/esn_pfxmgr.sv
dv/checkers/esn_pfx_checker.sv
dv/checkers/esn_pfxmgr_checker.sv
dv/unit/esn_pfx/tb_esn_pfx.sv
