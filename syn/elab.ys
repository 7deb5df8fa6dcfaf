read_slang -I rtl/include -f rtl/syw.f --top syw_top
hierarchy -check -top syw_top
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
stat
