rtl/esn_pkg.sv
rtl/esn_update_pkg.sv
rtl/mem/esn_ram_flops.sv
rtl/mem/esn_ram_row.sv
rtl/mem/esn_ram_tile.sv
rtl/mem/esn_ram_sp.sv
-f rtl/mem/sim/models.f
rtl/esn_vmap.sv
rtl/esn_report_pick.sv
rtl/esn_update_check.sv
rtl/esn_update_rtab.sv
rtl/esn_update_place.sv
rtl/esn_update_pm.sv
rtl/esn_update_post.sv
rtl/esn_fifo.sv
rtl/esn_update_heal.sv
rtl/esn_update_repair.sv
rtl/esn_update_rebuild.sv
rtl/esn_update_seq.sv
rtl/esn_update_slot.sv
rtl/esn_update_regs.sv
rtl/esn_update.sv
dv/checkers/esn_update_checker.sv
dv/checkers/esn_update_heal_checker.sv
dv/unit/esn_update/tb_esn_update.sv
