# Unbounded proof that mutant row 33 cannot change the free port of mw_vdt_egress
[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -sv frag_gold.v frag_gate.v frag_miter.sv
prep -top frag_miter

[files]
frag_gold.v
frag_gate.v
frag_miter.sv
