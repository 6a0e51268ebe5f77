# The record of a light job (fv_top with LightJob) is written within Bound cycles of the
# doorbell. As in completion.sby the doorbell falls in step 28 of every trace, so the
# assertion can fail only in frame 29 + Bound, and depth 772 decides a Bound of 740.
# late must fail: its trace is a light job whose OK record comes LateCount cycles or more
# after the doorbell, which covers the job and shows how close to the bound it can come.
[tasks]
bound
late

[options]
mode bmc
depth 772
timeout 3600
late: expect fail
late: vcd_sim on

[engines]
abc dc2; bmc3

[script]
read_rtlil light_cut.il
bound: delete t:$check n:*record_before_late* %i
late: delete t:$check n:*record_in_bound* %i

[files]
light_cut.il ../../../build/formal_top/light_cut.il
