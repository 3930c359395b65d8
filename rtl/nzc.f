-f rtl/nzc_rtl.f
