# Counter banks in their macro models, one of 256 rules in the reduced build
# and four quarter rows of 1,024 rules at full size. One rule is watched,
# every other input is free. k-induction at k = 2, unbounded. The banks stay
# SMT arrays, and bitwuzla closes the step in seconds where yices took
# minutes.
[tasks]
small
full

[options]
timeout 3600
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
small: read_slang -D ESN_BUILD_SMALL esn_pkg.sv esn_report_pick.sv esn_ram_flops.sv esn_ram_tile.sv esn_ram_row.sv esn_ram_sp.sv fakeram_32x46.v fakeram7_64x256.v fakeram_64x20.v fakeram7_64x21.v fakeram_64x22.v fakeram7_64x25.v fakeram7_64x28.v fakeram7_256x32.v fakeram7_256x34.v fakeram_256x64.v fakeram_256x128.v fakeram7_256x256.v fakeram_512x8.v fakeram7_2048x39.v  esn_action_count.sv esn_action.sv esn_slot_line.sv esn_action_props.sv --top esn_action_props
full: read_slang esn_pkg.sv esn_report_pick.sv esn_ram_flops.sv esn_ram_tile.sv esn_ram_row.sv esn_ram_sp.sv fakeram_32x46.v fakeram7_64x256.v fakeram_64x20.v fakeram7_64x21.v fakeram_64x22.v fakeram7_64x25.v fakeram7_64x28.v fakeram7_256x32.v fakeram7_256x34.v fakeram_256x64.v fakeram_256x128.v fakeram7_256x256.v fakeram_512x8.v fakeram7_2048x39.v  esn_action_count.sv esn_action.sv esn_slot_line.sv esn_action_props.sv --top esn_action_props
prep -top esn_action_props

[files]
rtl/esn_pkg.sv
rtl/esn_report_pick.sv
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
rtl/mem/sim/fakeram_256x64.v
rtl/mem/sim/fakeram_256x128.v
rtl/mem/sim/fakeram7_256x256.v
rtl/mem/sim/fakeram_512x8.v
rtl/mem/sim/fakeram7_2048x39.v
rtl/esn_action_count.sv
rtl/esn_action.sv
formal/esn_slot_line.sv
formal/esn_action_props.sv
