# Reduced build. The update engine, placement included, and the valid mask of
# esn_resolve run against a modelled intake. The rule table, spec checks,
# rebuild scans and part repair are cut to free outputs and placement reads
# free block metadata, so the proof holds whatever those return. k-induction
# at k = 2 with the i_ invariants of the harness, unbounded. That a pass never
# starts on a column in the valid mask is assumed; see the verification plan
# (Formal proofs).
[options]
timeout 3600
mode prove
depth 2

[engines]
smtbmc boolector

[script]
read_slang -D ESN_BUILD_SMALL esn_pkg.sv esn_report_pick.sv esn_update_pkg.sv esn_ram_flops.sv esn_ram_tile.sv esn_ram_row.sv esn_ram_sp.sv fakeram_32x46.v fakeram7_64x256.v fakeram_64x20.v fakeram7_64x21.v fakeram_64x22.v fakeram7_64x25.v fakeram7_64x28.v fakeram7_256x32.v fakeram7_256x34.v fakeram_256x128.v fakeram7_256x256.v fakeram_512x8.v fakeram7_2048x39.v  esn_ram_free.sv esn_update_check.sv esn_update_rtab.sv esn_update_place.sv esn_fifo.sv esn_update_pm.sv esn_update_post.sv esn_update_heal.sv esn_update_repair.sv esn_update_rebuild.sv esn_update_seq.sv esn_update_slot.sv esn_update_regs.sv esn_update.sv esn_resolve_lane.sv esn_resolve.sv esn_slot_line.sv esn_commit_props.sv --top esn_commit_props
prep -top esn_commit_props
# rule table
cutpoint w:u_update.rtab_rdata w:u_update.rtab_error w:u_update.update_scrub_err
# spec checks
cutpoint w:u_update.index_bad w:u_update.spec_check_fail w:u_update.check_code w:u_update.check_mac
cutpoint w:u_update.check_ipv6 w:u_update.check_length w:u_update.check_prefix w:u_update.check_pass
# part repair
cutpoint w:u_update.repair_target_bad w:u_update.label_target_bad w:u_update.repair_member
cutpoint w:u_update.repair_table w:u_update.owed_valid w:u_update.owed_column w:u_update.heal_valid
cutpoint w:u_update.update_written w:u_update.update_repair_target
# rebuild scans and checks
cutpoint w:u_update.meta_done w:u_update.meta_ok w:u_update.spec_differ w:u_update.labels_differ
cutpoint w:u_update.derived_eth_code w:u_update.derived_proto_code w:u_update.scan_block
cutpoint w:u_update.scan_block_last w:u_update.found_block w:u_update.rebuild_entry
cutpoint w:u_update.rebuild_accept w:u_update.rebuild_meta_bad w:u_update.scan_read
cutpoint w:u_update.scan_rule w:u_update.scan_last w:u_update.scan_error w:u_update.label_count_q
setundef -undriven -anyseq
memory_map

[files]
rtl/esn_pkg.sv
rtl/esn_report_pick.sv
rtl/esn_update_pkg.sv
rtl/mem/esn_ram_flops.sv
rtl/mem/esn_ram_tile.sv
rtl/mem/esn_ram_row.sv
rtl/mem/esn_ram_sp.sv
rtl/mem/sim/fakeram_32x46.v
rtl/mem/sim/fakeram7_64x256.v
rtl/mem/sim/fakeram_64x20.v
rtl/mem/sim/fakeram7_64x21.v
rtl/mem/sim/fakeram_64x22.v
rtl/mem/sim/fakeram7_64x25.v
rtl/mem/sim/fakeram7_64x28.v
rtl/mem/sim/fakeram7_256x32.v
rtl/mem/sim/fakeram7_256x34.v
rtl/mem/sim/fakeram_256x128.v
rtl/mem/sim/fakeram7_256x256.v
rtl/mem/sim/fakeram_512x8.v
rtl/mem/sim/fakeram7_2048x39.v
rtl/esn_update_check.sv
rtl/esn_update_rtab.sv
rtl/esn_update_place.sv
rtl/esn_fifo.sv
rtl/esn_update_pm.sv
rtl/esn_update_post.sv
rtl/esn_update_heal.sv
rtl/esn_update_repair.sv
rtl/esn_update_rebuild.sv
rtl/esn_update_seq.sv
rtl/esn_update_slot.sv
rtl/esn_update_regs.sv
rtl/esn_update.sv
rtl/esn_resolve_lane.sv
rtl/esn_resolve.sv
formal/esn_ram_free.sv
formal/esn_slot_line.sv
formal/esn_commit_props.sv
