-f rtl/fpu/fp_add.f
-f rtl/fpu/fma.f
-f rtl/fpu/fdiv.f
-f rtl/fpu/fcvt.f
