# macro contents become free values
# The resid delay fifo of ckd_fint_resid carries the column and pass-end flags that pace the
# residual stream, so it is kept with the flop memories and the products.
select -set macro t:$memrd_v2 r:MEMID=*u_macro.mem %i
select -set kept @macro r:MEMID=*u_resid.u_delay* %i
cutpoint @macro @kept %d
opt_clean
opt_mem
memory_collect
script cone.ys
