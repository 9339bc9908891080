set file_list $::env(ELAB_FILE_LIST)
set top $::env(ELAB_TOP)

yosys read_slang -D SYNTHESIS -f $file_list --top $top
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean

# no latch of any kind
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_* t:\$_SR_*

# loops, undriven and multiply driven nets
yosys check -assert
