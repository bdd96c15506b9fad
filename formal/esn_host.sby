# Reduced build with free AXI and update-engine inputs. The proof is
# k-induction at k = 12 and is unbounded once it closes. The i_ assertions in
# the harness are the invariants it needs.
[tasks]
prove
cover

[options]
timeout 3600
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -D ESN_BUILD_SMALL esn_pkg.sv esn_fifo.sv esn_host.sv esn_host_props.sv --top esn_host_props
prep -top esn_host_props
memory_map

[files]
rtl/esn_pkg.sv
rtl/esn_fifo.sv
rtl/esn_host.sv
formal/esn_host_props.sv
