# gate: no stream is valid while its consumer's clock is stopped, unbounded
# completion: the record of a one-PRB one-antenna one-layer job is written within Bound
# cycles of the doorbell, unbounded
# A run that ends at the timeout is undecided and fails.
[tasks]
gate
completion

[options]
mode prove
gate: timeout 1200
completion: timeout 600

[engines]
abc pdr

[script]
gate: read_rtlil gate_cut.il
completion: read_rtlil completion_cut.il

[files]
gate: gate_cut.il ../../../build/formal_top/gate_cut.il
completion: completion_cut.il ../../../build/formal_top/completion_cut.il
