-F common/common.f
-F core/core.f
-F icache/icache.f
-F vector/vector.f
-F cluster/cluster.f
-F mesh/mesh.f
-F memtile/memtile.f
-F top/top.f
