+define+ESN_BUILD_DUAL
-f dv/tb/tb_full.f
