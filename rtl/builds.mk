# the shipped build is the default; the cache-less build is linted too,
# because its generate branch is otherwise unchecked
BUILDS := default nocache
BUILD_default :=
BUILD_nocache := -GCACHE_KB=0
