-MAKEFLAGS OPT_FAST=-O0
-MAKEFLAGS VM_PARALLEL_BUILDS=0
-f dv/top/sources.f
-GCHANNELS=16
-GWAYS=8
-GPLANES=4
-GPAGES_PER_BLOCK=256
-GSUPERBLOCKS=4096
-GCACHE_SLOTS=65536
-GLOGICAL_PAGES=1875000000
