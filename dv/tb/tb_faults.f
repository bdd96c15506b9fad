+define+ESN_TESTS_GROUP
+define+ESN_TESTS_REPAIR
+define+ESN_TESTS_FAULTS
-f dv/tb/tb.f
