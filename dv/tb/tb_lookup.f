+define+ESN_TESTS_GROUP
+define+ESN_TESTS_LOOKUP
-f dv/tb/tb.f
