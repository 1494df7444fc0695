yosys -import
set top $::env(DRN_TOP)
yosys read_slang -f rtl/drn.f --top $top -D SYNTHESIS
yosys hierarchy -check -top $top
yosys proc
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
yosys check -assert
