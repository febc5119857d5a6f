[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL knp_pkg.sv knp_icache_mshr.sv knp_icache_mshr_fv.sv --top knp_icache_mshr_fv
prep -top knp_icache_mshr_fv

[files]
rtl/pkg/knp_pkg.sv
rtl/icache/knp_icache_mshr.sv
dv/formal/mshr/knp_icache_mshr_fv.sv
