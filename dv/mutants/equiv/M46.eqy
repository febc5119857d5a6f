[gold]
# four sets keep both arrays in flops, because eqy cannot partition around the macro black boxes
read_slang --ignore-assertions -D SYNTHESIS -G SETS=4 -G WAYS=3 -G SLOTS=2 rtl/pkg/knp_pkg.sv rtl/pkg/knp_uop_pkg.sv rtl/pkg/knp_uc_pkg.sv rtl/lib/knp_ram_sp.sv rtl/lib/knp_ram_tile.sv rtl/uc/knp_uc_array.sv --top knp_uc_array
prep -flatten -top knp_uc_array
opt_clean -purge

[gate]
# the mutated loop reads a fourth chain way, which slang rejects unless told otherwise
read_slang --ignore-assertions -D SYNTHESIS -G SETS=4 -G WAYS=3 -G SLOTS=2 -Wno-error=index-oob rtl/pkg/knp_pkg.sv rtl/pkg/knp_uop_pkg.sv rtl/pkg/knp_uc_pkg.sv rtl/lib/knp_ram_sp.sv rtl/lib/knp_ram_tile.sv build/equiv/M46/gate/knp_uc_array.sv --top knp_uc_array
prep -flatten -top knp_uc_array
opt_clean -purge

[strategy sat]
use sat
depth 2
timeout 20

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
