+define+ESN_TESTS_GROUP
+define+ESN_TESTS_LOOKUP
+define+ESN_TESTS_PROTECTION
+define+ESN_TESTS_CUCKOO
-f dv/tb/tb.f
