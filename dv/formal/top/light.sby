# The record of a light job (fv_top with LightJob) is written within Bound cycles of the
# doorbell. As in completion.sby the doorbell falls in step 28 of every trace, so the
# assertion can fail only in frame 29 + Bound, and depth 772 decides a Bound of 740.
# The late tasks must fail: their trace is a light job whose OK record comes LateCount cycles
# or more after the doorbell, which covers the job and shows how close to the bound it comes.
# The placed tasks run the one descriptor of LightPlaced instead of the whole class.
[tasks]
bound class record_bound
late class record_late
placed_bound placed record_bound
placed_late placed record_late

[options]
mode bmc
depth 772
timeout 3600
record_late: expect fail
record_late: vcd_sim on

[engines]
abc dc2; bmc3

[script]
read_rtlil light_cut.il
record_bound: delete t:$check n:*record_before_late* %i
record_late: delete t:$check n:*record_in_bound* %i

[files]
class: light_cut.il ../../../build/formal_top/light_cut.il
placed: light_cut.il ../../../build/formal_top/light_placed_cut.il
