-f rtl/nzc_rtl.f
-GNZC_HAS_EQ=0
-GNZC_HAS_OQPSK=0
