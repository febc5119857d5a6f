[tasks]
prove

[options]
prove: mode prove
prove: depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL knp_pkg.sv knp_uop_pkg.sv knp_uq.sv knp_stream_fv.sv knp_uq_fv.sv --top knp_uq_fv
prep -top knp_uq_fv
memory_map
opt -fast

[files]
rtl/pkg/knp_pkg.sv
rtl/pkg/knp_uop_pkg.sv
rtl/uq/knp_uq.sv
dv/formal/common/knp_stream_fv.sv
dv/formal/uq/knp_uq_fv.sv
