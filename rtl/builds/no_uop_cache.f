// without the micro-op cache
-GUOP_CACHE_EN=0
-GPREFETCH_EN=1
-GINDIRECT_EN=1
