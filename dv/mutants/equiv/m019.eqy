# each signal of the writeback is proved whole, in one partition, because one
# partition a bit gave 627 partitions, each costing a process
[collect *]
join *
