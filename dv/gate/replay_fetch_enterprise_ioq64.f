+define+HN_ENTERPRISE
+define+HN_NUM_IOQ=64
-F replay_fetch.f
