# Unbounded proof that mutant row 15 cannot change an output, for the shipped
# build (32 replicas, one phase) and two phased builds
[tasks]
shipped
phases4
phases32

[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -sv frag_gold.v frag_gate.v frag_miter.sv
shipped: chparam -set REPLICAS 32 frag_miter
phases4: chparam -set REPLICAS 8 frag_miter
phases32: chparam -set REPLICAS 1 frag_miter
prep -top frag_miter

[files]
frag_gold.v
frag_gate.v
frag_miter.sv
