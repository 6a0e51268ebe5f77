# stored data and products become free values, except the memories and products that
# steer the job: the job queue, the flop FIFOs of ckd_dma, the tag FIFO, LDL arrays and LDL
# tag slots of ckd_wgt, the residual FIFO of ckd_fint_resid, the case tables, and the
# products that find a subcarrier's PRB and a position's first pilot
select -set reads t:$memrd_v2
select -set kept @reads r:MEMID=*u_cmd.u_ring.u_queue_ram* %i @reads r:MEMID=*u_dma.*g_flop* %i %u
select -set kept @kept @reads r:MEMID=*u_wgt.u_tags* %i %u
select -set kept @kept @reads r:MEMID=*u_wgt.u_ldl.b_q* %i %u
select -set kept @kept @reads r:MEMID=*u_wgt.u_ldl.pass_q* %i %u
select -set kept @kept @reads r:MEMID=*u_resid.u_delay* %i %u
select -set kept @kept @reads r:MEMID=$auto$proc_rom* %i %u
select -set products t:$mul
select -set index @products a:src=ckd_ls.sv:274* %i @products a:src=ckd_fint.sv:143* %i %u
select -set index @index @products a:src=ckd_fint_resid.sv:11[78]* %i %u
# The products are picked by source line, so a line that moves must stop the build instead
# of cutting a product that steers the job.
select -assert-count 26 @kept
select -assert-count 7 @index
cutpoint @reads @kept %d
cutpoint @products @index %d
opt_clean
opt_mem
memory_collect
script cone.ys
