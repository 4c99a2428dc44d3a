// product RTL on the platform macros, read by synthesis and layout
+define+MEL_NUM_CTX=4096
+define+MEL_NUM_PAGES=8
+define+MEL_NUM_JOBS=16
+define+MEL_ASAP7_MACROS
-f rtl/mel_src.f
