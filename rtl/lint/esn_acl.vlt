`verilator_config

// PACKAGES
lint_off -rule UNUSEDPARAM -file "*rtl/esn_pkg.sv"  // shared sizes and encodings, each unit reads only its own
lint_off -rule UNUSEDPARAM -file "*rtl/esn_pfx_pkg.sv"  // shared sizes and encodings, each unit reads only its own
lint_off -rule UNUSEDSIGNAL -file "*rtl/esn_pkg.sv" -match "*function variable*"  // field extract functions take the whole key and return a slice

// WRAPPERS
lint_off -rule SYNCASYNCNET -file "*rtl/mem/esn_reset_sync.sv"  // the synchronizer output is the design's asynchronous reset by intent

// SHARED PIPELINE BUSES
lint_off -rule UNUSEDSIGNAL -file "*rtl/esn_*.sv" -match "Bits of * not used: 'intake_key_s0'*"  // the stage-0 key goes to every unit and each takes only its own fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/esn_*.sv" -match "Bits of * not used: 'intake_slot'*"  // slot records go to every unit and each takes only its own fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/esn_*.sv" -match "Bits of * not used: 'slot*'*"  // the same slot records, delayed or passed to a function inside a unit
lint_off -rule UNUSEDSIGNAL -file "*rtl/esn_*.sv" -match "Bits of * not used: 'resolve_lookup_s1?'*"  // the lookup result feeds the action store and the result assembly, which split its fields
