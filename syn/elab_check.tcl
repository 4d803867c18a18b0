yosys hierarchy -check -top pg_cpm_demod
yosys proc
yosys flatten
yosys opt_clean
yosys check -assert
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
