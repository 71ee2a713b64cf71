# shipped builds: the feature cache is not built yet, so every shipped build
# leaves it out; the plan's default has a 128 KB cache
BUILDS := nocache nocache_one_port
BUILD_nocache := -GCACHE_KB=0
BUILD_nocache_one_port := -GCACHE_KB=0 -GFEAT_PORTS=1
