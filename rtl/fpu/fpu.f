-f rtl/fpu/fp_add.f
-f rtl/fpu/fma.f
