# The irq pin of mw_top must be the output of one flop with asynchronous reset
hierarchy -check -top mw_top
proc
flatten
opt_clean -purge

# The reader gives a reset flop as an asynchronous load of a constant
opt_dff

select -list w:irq %ci1
select -assert-count 1 w:irq %ci1:+$adff,$adffe[Q] t:$adff t:$adffe %u %i
