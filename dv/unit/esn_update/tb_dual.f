+define+ESN_BUILD_SMALL
+define+ESN_BUILD_DUAL
-f dv/unit/esn_update/tb_full.f
