// without the prefetcher
-GUOP_CACHE_EN=1
-GPREFETCH_EN=0
-GINDIRECT_EN=1
