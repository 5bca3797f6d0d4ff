+define+TBX_SMALL
-f rtl/tbx.f
