-f rtl/esn_acl.f
-f rtl/mem/sim/models.f
+define+ESN_FAULT_INJECT
+incdir+dv/tb
dv/checkers/esn_action_checker.sv
dv/checkers/esn_action_count_checker.sv
dv/checkers/esn_action_mirror_checker.sv
dv/checkers/esn_bvmem_checker.sv
dv/checkers/esn_stride_control_checker.sv
dv/checkers/esn_commit_checker.sv
dv/checkers/esn_fifo_mirror_checker.sv
dv/checkers/esn_host_checker.sv
dv/checkers/esn_host_mirror_checker.sv
dv/checkers/esn_intake_checker.sv
dv/checkers/esn_intake_mirror_checker.sv
dv/checkers/esn_pfx_checker.sv
dv/checkers/esn_pfxmgr_checker.sv
dv/checkers/esn_resolve_checker.sv
dv/checkers/esn_resolve_mirror_checker.sv
dv/checkers/esn_report_pick_checker.sv
dv/checkers/esn_scrub_checker.sv
dv/checkers/esn_update_checker.sv
dv/checkers/esn_update_heal_checker.sv
dv/checkers/esn_vmap_checker.sv
dv/tb/esn_ref_model.sv
dv/tb/esn_rule_gen.sv
dv/tb/esn_key_source.sv
dv/tb/esn_result_sink.sv
dv/tb/esn_axil_host.sv
dv/tb/esn_fault_inject.sv
dv/tb/tb_esn_acl.sv
