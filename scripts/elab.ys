read_slang -f rtl/gfl_top.f --top gfl_top
hierarchy -check -top gfl_top
proc
opt_clean
tee -o build/elab/check.txt check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
stat -top gfl_top
