-MAKEFLAGS OPT_FAST=-O1
+define+TB_TOP_FORMAT_WAIT_TESTS
-f dv/top/sources.f
-GCHANNELS=4
-GWAYS=1
-GPLANES=1
-GPAGES_PER_BLOCK=16
-GSUPERBLOCKS=32
-GCACHE_SLOTS=1024
-GLOGICAL_PAGES=4216
