yosys read_slang -f rtl/qh_top.f --top qh_top
yosys hierarchy -check -top qh_top
yosys proc
yosys flatten
yosys opt_clean
yosys check -assert
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys stat
