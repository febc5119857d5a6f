[gold]
read_slang --ignore-assertions -D SYNTHESIS rtl/pkg/knp_pkg.sv rtl/pkg/knp_uop_pkg.sv rtl/align/knp_align_pkg.sv rtl/align/knp_align_scan.sv --top knp_align_scan
prep -top knp_align_scan

[gate]
read_slang --ignore-assertions -D SYNTHESIS rtl/pkg/knp_pkg.sv rtl/pkg/knp_uop_pkg.sv rtl/align/knp_align_pkg.sv build/equiv/M14/gate/knp_align_scan.sv --top knp_align_scan
prep -top knp_align_scan

[strategy sat]
use sat
depth 2
timeout 20

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
