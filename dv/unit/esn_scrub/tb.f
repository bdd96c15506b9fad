+define+ESN_BUILD_SMALL
-f dv/unit/esn_scrub/tb_full.f
