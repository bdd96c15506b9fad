# Unbounded proof by k-induction that mutant m037 (a reset value of esn_pfxmgr_path)
# gives the same outputs as the design from reset on. The mutant runner
# supplies gold.sv, the design's module, and gate.sv, the mutated one.
[options]
mode prove
depth 4
timeout 900

[engines]
smtbmc yices

[script]
read_slang esn_pkg.sv esn_pfx_pkg.sv gold.sv gate.sv esn_pfxmgr_path_equiv.sv --top esn_pfxmgr_path_equiv
prep -top esn_pfxmgr_path_equiv
async2sync
memory_map

[files]
rtl/esn_pkg.sv
rtl/esn_pfx_pkg.sv
dv/mutants/equiv/esn_pfxmgr_path_equiv.sv
