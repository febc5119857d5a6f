[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL knp_ras.sv knp_ras_fv.sv --top knp_ras_fv
prep -top knp_ras_fv

[files]
rtl/bpu/knp_ras.sv
dv/formal/ras/knp_ras_fv.sv
