+define+MKB_LANES=64
+define+MKB_NTAPS=15
+define+MKB_GRAD_LANES=16
-f rtl/mkb_common.f
