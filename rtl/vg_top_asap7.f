// verdigris-cc RTL for ASAP7, tables over 4,096 bits on 128x64 register-file macros
+define+VG_ASAP7
-f rtl/vg_top.f
