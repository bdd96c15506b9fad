+define+ESN_TESTS_GROUP
+define+ESN_TESTS_REPAIR
-f dv/tb/tb.f
