[gold]
# four sets keep every array in flops, because eqy cannot partition around the macro black boxes
read_slang --ignore-assertions -D SYNTHESIS -G SETS=4 rtl/pkg/knp_pkg.sv rtl/lib/knp_ram_sp.sv rtl/lib/knp_ram_tile.sv rtl/icache/knp_icache_data.sv --top knp_icache_data
prep -flatten -top knp_icache_data
opt_clean -purge

[gate]
# the mutated loop connects a fifth way, which slang rejects unless told otherwise
read_slang --ignore-assertions -D SYNTHESIS -G SETS=4 -Wno-error=index-oob rtl/pkg/knp_pkg.sv rtl/lib/knp_ram_sp.sv rtl/lib/knp_ram_tile.sv build/equiv/M29/gate/knp_icache_data.sv --top knp_icache_data
prep -flatten -top knp_icache_data
opt_clean -purge

[strategy sat]
use sat
depth 2
timeout 20

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
