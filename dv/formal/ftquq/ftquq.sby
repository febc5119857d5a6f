[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL knp_pkg.sv knp_uop_pkg.sv knp_perc_pkg.sv knp_ind_pkg.sv knp_ftq.sv knp_uq.sv knp_ftq_uq_fv.sv --top knp_ftq_uq_fv
prep -top knp_ftq_uq_fv
memory_map
techmap
opt -fast
stat

[files]
rtl/pkg/knp_pkg.sv
rtl/pkg/knp_uop_pkg.sv
rtl/bpu/knp_perc_pkg.sv
rtl/bpu/knp_ind_pkg.sv
rtl/bpu/knp_ftq.sv
rtl/uq/knp_uq.sv
dv/formal/ftquq/knp_ftq_uq_fv.sv
