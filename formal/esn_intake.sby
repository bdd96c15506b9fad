# Reduced build. The proof is k-induction at k = 20 and is unbounded once it
# closes. The i_ assertions in the harness are the invariants it needs. Init
# alone takes 270 cycles, too deep for a cover search here, so the antecedents
# are covered by the simulation copy in dv/checkers/esn_intake_mirror_checker.sv.
[options]
timeout 3600
mode prove
depth 20

[engines]
smtbmc yices

[script]
read_slang -D ESN_BUILD_SMALL esn_pkg.sv esn_intake.sv esn_intake_props.sv --top esn_intake_props
prep -top esn_intake_props

[files]
rtl/esn_pkg.sv
rtl/esn_intake.sv
formal/esn_intake_props.sv
