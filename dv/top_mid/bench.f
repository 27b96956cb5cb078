-MAKEFLAGS OPT_FAST=-O1
-f dv/top/sources.f
-GCHANNELS=8
-GWAYS=4
-GPLANES=2
-GPAGES_PER_BLOCK=64
-GSUPERBLOCKS=256
-GCACHE_SLOTS=4096
-GLOGICAL_PAGES=3561676
