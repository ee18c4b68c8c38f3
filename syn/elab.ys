# Elaboration check of a whole block: no latch, loop, undriven or multiply driven net
read_slang -F rtl/vy_nbldpc.f --top vy_nbldpc -DSYNTHESIS
hierarchy -check -top vy_nbldpc
proc
opt_clean
tee -o build/elab/latches.txt select -list t:$dlatch t:$adlatch t:$dlatchsr
check -assert
tee -o build/elab/stat.txt stat
