-f rtl/nzc_rtl.f
-GNZC_HAS_OQPSK=0
