+define+ESN_BUILD_SMALL
-f dv/tb/tb_full.f
