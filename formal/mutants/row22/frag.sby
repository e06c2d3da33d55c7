# Unbounded proof that mutant row 22 cannot change what mw_flw sees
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
