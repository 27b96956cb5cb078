-MAKEFLAGS OPT_FAST=-O1
+define+TB_TOP_TEST_FILES
+define+TB_TOP_HOST_TESTS
-f dv/top/sources.f
-GCHANNELS=4
-GWAYS=2
-GPLANES=4
-GPAGES_PER_BLOCK=64
-GSUPERBLOCKS=2048
-GCACHE_SLOTS=1024
-GLOGICAL_PAGES=14232780
