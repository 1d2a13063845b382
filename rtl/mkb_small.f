+define+MKB_LANES=16
+define+MKB_NTAPS=9
+define+MKB_GRAD_LANES=16
-f rtl/mkb_common.f
