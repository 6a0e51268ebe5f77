# products and memory contents become free values, except in the flop rings of ckd_fifo and
# the pass slots of ckd_wgt_ldl, which carry the pass and end tags of the streams
# memory_collect joins each kept memory's write ports to its read ports, so that the cone
# keeps them
select -set kept t:$memrd_v2 r:MEMID=*.g_flop.storage_q r:MEMID=*u_wgt.u_ldl.pass_q %u %i
select -set cut t:$memrd_v2 @kept %d
cutpoint t:$mul
cutpoint @cut
opt_clean
opt_mem
memory_collect
script cone.ys
