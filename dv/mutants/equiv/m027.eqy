# each signal of the reduction tree is proved whole, in one partition, because
# one partition a bit gave over 4,000 partitions, each costing a process
[collect *]
join *
