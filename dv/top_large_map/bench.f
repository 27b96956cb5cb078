-MAKEFLAGS OPT_FAST=-O1
-f dv/top/sources.f
-GCHANNELS=4
-GWAYS=2
-GPLANES=4
-GPAGES_PER_BLOCK=64
-GSUPERBLOCKS=4096
-GCACHE_SLOTS=1024
-GLOGICAL_PAGES=28465561
