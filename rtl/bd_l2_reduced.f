+define+BD_REDUCED
-f rtl/bd_l2.f
