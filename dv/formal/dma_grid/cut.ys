# products and memory reads become free values, except in the flop rings of ckd_fifo
select -set kept t:$memrd_v2 r:MEMID=*.g_flop.storage_q %i
select -set cut t:$memrd_v2 @kept %d
cutpoint t:$mul
cutpoint @cut
opt_clean
opt_mem
memory_collect
script ../top/cone.ys
