# Elaboration checks, run after the Makefile has read the design
# RAM arrays stay as memory cells here, so the full-size design is checked.
hierarchy -check -top mw_top
proc

# No latches
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# No initial values
select -assert-none a:init

# No logic loops, undriven or multiply driven nets, across module boundaries too
flatten
check -assert
stat
