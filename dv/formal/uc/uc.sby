[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL knp_pkg.sv knp_uop_pkg.sv knp_uc_pkg.sv knp_ram_macro.sv knp_ram_tile.sv knp_ram_sp.sv knp_uc_array.sv knp_uc_state.sv knp_uc_lookup.sv knp_uc_compact.sv knp_uc_build.sv knp_uc.sv knp_uc_inval_check.sv knp_uc_inval_inv.sv knp_uc_fv.sv --top knp_uc_fv
prep -top knp_uc_fv
memory_map
opt -fast
stat

[files]
rtl/pkg/knp_pkg.sv
rtl/pkg/knp_uop_pkg.sv
rtl/pkg/knp_uc_pkg.sv
rtl/lib/knp_ram_macro.sv
rtl/lib/knp_ram_tile.sv
rtl/lib/knp_ram_sp.sv
rtl/uc/knp_uc_array.sv
rtl/uc/knp_uc_state.sv
rtl/uc/knp_uc_lookup.sv
rtl/uc/knp_uc_compact.sv
rtl/uc/knp_uc_build.sv
rtl/uc/knp_uc.sv
dv/formal/uc/knp_uc_inval_check.sv
dv/formal/uc/knp_uc_inval_inv.sv
dv/formal/uc/knp_uc_fv.sv
