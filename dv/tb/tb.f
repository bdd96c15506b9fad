-f rtl/esn_acl_small.f
-f rtl/mem/sim/models.f
+define+ESN_FAULT_INJECT
+incdir+dv/tb
dv/tb/esn_ref_model.sv
dv/tb/esn_rule_gen.sv
dv/tb/esn_key_source.sv
dv/tb/esn_result_sink.sv
dv/tb/esn_axil_host.sv
dv/tb/esn_fault_inject.sv
dv/tb/tb_esn_acl.sv
