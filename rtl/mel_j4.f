+define+MEL_NUM_CTX=4096
+define+MEL_NUM_PAGES=8
+define+MEL_NUM_JOBS=4
-f rtl/mel_src.f
