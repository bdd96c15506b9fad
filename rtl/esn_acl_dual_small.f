+define+ESN_BUILD_SMALL
+define+ESN_BUILD_DUAL
-f rtl/esn_acl.f
