# Reduced build. The update engine runs against a modelled intake, with every
# other input free and the rule table reading free data, so the proof holds
# whatever the placement and the tables return. PDR, unbounded. That a pass
# never starts on a column in the valid mask is assumed here; see the
# verification plan (Formal proofs) for how the pieces join.
[options]
timeout 600
mode prove

[engines]
abc pdr

[script]
read_slang -D ESN_BUILD_SMALL esn_pkg.sv esn_update_pkg.sv esn_ram_flops.sv esn_ram_tile.sv esn_ram_row.sv esn_ram_sp.sv fakeram_32x46.v fakeram7_64x256.v fakeram_64x20.v fakeram7_64x21.v fakeram_64x22.v fakeram7_64x25.v fakeram7_64x28.v fakeram7_256x32.v fakeram7_256x34.v fakeram_256x128.v fakeram7_256x256.v fakeram_512x8.v fakeram7_2048x39.v  esn_ram_free.sv esn_update_check.sv esn_update_rtab.sv esn_update_place.sv esn_fifo.sv esn_update_pm.sv esn_update_post.sv esn_update_repair.sv esn_update_rebuild.sv esn_update_seq.sv esn_update_slot.sv esn_update_regs.sv esn_update.sv esn_slot_line.sv esn_commit_props.sv --top esn_commit_props
prep -top esn_commit_props
setundef -undriven -anyseq
memory_map

[files]
rtl/esn_pkg.sv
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
rtl/esn_update_repair.sv
rtl/esn_update_rebuild.sv
rtl/esn_update_seq.sv
rtl/esn_update_slot.sv
rtl/esn_update_regs.sv
rtl/esn_update.sv
formal/esn_ram_free.sv
formal/esn_slot_line.sv
formal/esn_commit_props.sv
