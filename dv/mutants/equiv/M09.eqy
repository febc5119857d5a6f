[gold]
read_slang --ignore-assertions -D SYNTHESIS rtl/pkg/knp_pkg.sv rtl/bpu/knp_btb_pkg.sv rtl/bpu/knp_btb_l0.sv --top knp_btb_l0
prep -flatten -top knp_btb_l0
opt_clean -purge

[gate]
# the mutated loop reads one bit past the valid vector, which slang rejects unless told otherwise
read_slang --ignore-assertions -D SYNTHESIS -Wno-error=index-oob rtl/pkg/knp_pkg.sv rtl/bpu/knp_btb_pkg.sv build/equiv/M09/gate/knp_btb_l0.sv --top knp_btb_l0
prep -flatten -top knp_btb_l0
opt_clean -purge

[strategy sat]
use sat
depth 2
timeout 20

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
