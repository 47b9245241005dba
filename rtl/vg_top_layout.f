// verdigris-cc RTL for ASAP7 at the layout size, tables over 4,096 bits on 128x64 register-file macros
+define+VG_LAYOUT
-f rtl/vg_top_asap7.f
