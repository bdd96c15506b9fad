# Reduced build, 4 blocks of 64 columns. Hits, valid mask, commits and
# metadata writes are free. k-induction at k = 2, unbounded once it closes.
[options]
timeout 3600
mode prove
depth 2

[engines]
smtbmc boolector

[script]
read_slang -D ESN_BUILD_SMALL esn_pkg.sv esn_report_pick.sv esn_slot_line.sv esn_resolve_lane.sv esn_resolve.sv esn_resolve_props.sv --top esn_resolve_props
prep -top esn_resolve_props

[files]
rtl/esn_pkg.sv
rtl/esn_report_pick.sv
rtl/esn_resolve_lane.sv
rtl/esn_resolve.sv
formal/esn_slot_line.sv
formal/esn_resolve_props.sv
