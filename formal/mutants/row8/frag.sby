# Unbounded proof that mutant row 8 cannot change an output (sby -f frag.sby pdr)
[tasks]
pdr
kind

[options]
pdr: mode prove
kind: mode prove
kind: depth 4

[engines]
pdr: abc pdr
kind: smtbmc yices

[script]
read_verilog -sv frag_gold.v frag_gate.v frag_miter.sv
prep -top frag_miter

[files]
frag_gold.v
frag_gate.v
frag_miter.sv
