[tasks]
prove
cover
delivery

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 12
delivery: mode prove
delivery: depth 8

[engines]
smtbmc bitwuzla

[script]
~delivery: read_slang -DFORMAL knp_pkg.sv knp_uop_pkg.sv knp_perc_pkg.sv knp_ind_pkg.sv knp_rf_1r1w.sv knp_ftq_meta.sv knp_ftq_hist.sv knp_ftq_start.sv knp_ftq_ckpt.sv knp_ftq_redirect.sv knp_ftq_override.sv knp_ftq_commit.sv knp_ftq_state.sv knp_ftq_ptr.sv knp_ftq.sv knp_uq.sv knp_stream_fv.sv knp_ftq_uq_fv.sv --top knp_ftq_uq_fv
delivery: read_slang -DFORMAL knp_pkg.sv knp_uop_pkg.sv knp_perc_pkg.sv knp_ind_pkg.sv knp_rf_1r1w.sv knp_ftq_meta.sv knp_ftq_hist.sv knp_ftq_start.sv knp_ftq_ckpt.sv knp_ftq_redirect.sv knp_ftq_override.sv knp_ftq_commit.sv knp_ftq_state.sv knp_ftq_ptr.sv knp_ftq.sv knp_uq.sv knp_stream_fv.sv knp_ftq_uq_fv.sv --top knp_ftq_uq_fv -G FTQ_ENTRIES=2 -G DEPTH=4 -G DEC_LANES=1 -G UC_LANES=2 -G MAX_LENGTH=2 -G PROVE_DELIVERY=1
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
rtl/lib/knp_rf_1r1w.sv
rtl/bpu/knp_ftq_meta.sv
rtl/bpu/knp_ftq_hist.sv
rtl/bpu/knp_ftq_start.sv
rtl/bpu/knp_ftq_ckpt.sv
rtl/bpu/knp_ftq_redirect.sv
rtl/bpu/knp_ftq_override.sv
rtl/bpu/knp_ftq_commit.sv
rtl/bpu/knp_ftq_state.sv
rtl/bpu/knp_ftq_ptr.sv
rtl/bpu/knp_ftq.sv
rtl/uq/knp_uq.sv
dv/formal/common/knp_stream_fv.sv
dv/formal/ftquq/knp_ftq_uq_fv.sv
