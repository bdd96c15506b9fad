+define+ESN_BUILD_SMALL
-f rtl/esn_acl.f
