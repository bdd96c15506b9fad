+define+ESN_BUILD_DUAL
-f rtl/esn_acl.f
