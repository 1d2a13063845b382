+define+MKB_LANES=4
+define+MKB_NTAPS=15
+define+MKB_GRAD_LANES=4
-f rtl/mkb_common.f
