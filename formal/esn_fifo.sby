# Unbounded proofs by PDR at the command and status queue depths and at an
# odd depth that exercises pointer wrap. The cover run shows the tracked
# entry reaching a full queue and a wrap.
[tasks]
depth2 prove
depth3 prove
depth4 prove
cover

[options]
timeout 3600
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
depth2: read_slang esn_fifo.sv esn_fifo_props.sv --top esn_fifo_props -G Depth=2
depth3: read_slang esn_fifo.sv esn_fifo_props.sv --top esn_fifo_props -G Depth=3
depth4: read_slang esn_fifo.sv esn_fifo_props.sv --top esn_fifo_props -G Depth=4
cover: read_slang esn_fifo.sv esn_fifo_props.sv --top esn_fifo_props -G Depth=4
prep -top esn_fifo_props
memory_map

[files]
rtl/esn_fifo.sv
formal/esn_fifo_props.sv
