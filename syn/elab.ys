# Structural check of the whole design
read_slang -f rtl/mto.f --top mto_top -G TS_FIFO_DEPTH=64
hierarchy -check -top mto_top
proc
flatten
opt_clean
tee -o build/elab/check.txt check
tee -o build/elab/latches.txt select -count t:$dlatch t:$adlatch t:$dlatchsr t:$sr
tee -o build/elab/stat.txt stat
