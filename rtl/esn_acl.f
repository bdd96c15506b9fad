rtl/esn_pkg.sv
rtl/esn_update_pkg.sv
rtl/esn_pfx_pkg.sv
rtl/mem/esn_reset_sync.sv
rtl/mem/esn_ram_sp.sv
rtl/esn_intake.sv
rtl/esn_vmap.sv
rtl/esn_pfx_copies.sv
rtl/esn_pfx.sv
rtl/esn_pfxmgr.sv
rtl/esn_stride_control.sv
rtl/esn_bvmem.sv
rtl/esn_range.sv
rtl/esn_resolve_lane.sv
rtl/esn_resolve.sv
rtl/esn_action_count.sv
rtl/esn_action.sv
rtl/esn_update.sv
rtl/esn_scrub.sv
rtl/esn_host.sv
rtl/esn_acl.sv
rtl/mem/esn_ram_flops.sv
rtl/mem/esn_ram_row.sv
rtl/mem/esn_ram_tile.sv
rtl/esn_bvmem_pick.sv
rtl/esn_bvmem_stride.sv
rtl/esn_update_check.sv
rtl/esn_update_rtab.sv
rtl/esn_update_place.sv
rtl/esn_fifo.sv
rtl/esn_report_pick.sv
rtl/esn_update_pm.sv
rtl/esn_update_post.sv
rtl/esn_update_heal.sv
rtl/esn_update_repair.sv
rtl/esn_update_rebuild.sv
rtl/esn_update_seq.sv
rtl/esn_update_slot.sv
rtl/esn_update_regs.sv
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
