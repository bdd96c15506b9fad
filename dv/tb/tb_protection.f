+define+ESN_TESTS_GROUP
+define+ESN_TESTS_PROTECTION
-f dv/tb/tb.f
