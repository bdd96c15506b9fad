# Proof that mutant m050 (a slice of the heal target row one bit wider in
# esn_pfx, which its assignment truncates to the same bits) leaves the
# dual-lane engine unchanged. The runner's gate differs from the design's
# module in that one continuous assignment, so the harness drives both
# engines with the same inputs and proves that the assigned signal is equal
# for every input. The assertion fails on a slice that takes other bits.
[options]
mode prove
depth 1
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D ESN_BUILD_SMALL -D ESN_BUILD_DUAL esn_pkg.sv esn_pfx_pkg.sv esn_report_pick.sv esn_ram_flops.sv esn_ram_tile.sv esn_ram_row.sv esn_ram_sp.sv fakeram_32x46.v esn_pfx_copies.sv gold.sv gate.sv esn_pfx_equiv.sv --top esn_pfx_equiv
prep -top esn_pfx_equiv
async2sync

[files]
rtl/esn_pkg.sv
rtl/esn_pfx_pkg.sv
rtl/esn_report_pick.sv
rtl/mem/esn_ram_flops.sv
rtl/mem/esn_ram_tile.sv
rtl/mem/esn_ram_row.sv
rtl/mem/esn_ram_sp.sv
rtl/mem/sim/fakeram_32x46.v
rtl/esn_pfx_copies.sv
dv/mutants/equiv/esn_pfx_equiv.sv
