# so_d is only read under so_load, where every field of it is assigned, so its
# default is compared through so_q, with so_load derived from the state
[match *]
gold-nomatch so_d
gate-nomatch so_d
gold-nomatch so_load
gate-nomatch so_load
