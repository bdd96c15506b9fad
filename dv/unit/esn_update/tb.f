+define+ESN_BUILD_SMALL
-f dv/unit/esn_update/tb_full.f
