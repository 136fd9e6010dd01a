// default build
-GUOP_CACHE_EN=1
-GPREFETCH_EN=1
-GINDIRECT_EN=1
