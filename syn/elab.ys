read_slang --ignore-assertions -D SYNTHESIS -f rtl/knp_ifu.f -f syn/knp_syn.f --top knp_ifu
hierarchy -check -top knp_ifu
proc
flatten
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
