# gate: no stream is valid while its consumer's clock is stopped, to the depth below, which
# is meant to cover the setup and one small job
# completion: a one-PRB one-antenna one-layer job raises its record interrupt within Bound
# cycles of the doorbell; the depth covers the setup and the bound
# Either run ends after the timeout, and a run that has not reached its depth fails.
[tasks]
gate
completion

[options]
mode bmc
gate: depth 800
completion: depth 2060
timeout 600

[engines]
smtbmc yices

[script]
gate: read_rtlil gate.il
completion: read_rtlil completion.il

[files]
gate: gate.il ../../../build/formal_top/gate.il
completion: completion.il ../../../build/formal_top/completion.il
