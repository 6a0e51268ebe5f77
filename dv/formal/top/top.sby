# gate: no stream is valid while its consumer's clock is stopped, bounded to the depth below
# completion: a one-PRB one-antenna one-layer job writes its record within Bound cycles of the
# doorbell, bounded to the depth below
[tasks]
gate
completion

[options]
mode bmc
gate: depth 400
completion: depth 800
timeout 3600

[engines]
smtbmc yices

[script]
gate: read_rtlil gate.il
completion: read_rtlil completion.il

[files]
gate: gate.il ../../../build/formal_top/gate.il
completion: completion.il ../../../build/formal_top/completion.il
