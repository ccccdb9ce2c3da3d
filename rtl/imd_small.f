+define+IMD_SMALL
-f rtl/imd.f
