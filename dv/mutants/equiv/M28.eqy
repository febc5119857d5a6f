[gold]
# sizes of the formal proof, because the full line buffers take minutes per partition
read_slang --ignore-assertions -D SYNTHESIS -G COUNT=8 -G REQS=3 -G LINE_W=2 -G SET_W=1 -G BEAT_W=16 rtl/pkg/knp_pkg.sv rtl/icache/knp_icache_mshr.sv --top knp_icache_mshr
prep -top knp_icache_mshr

[gate]
read_slang --ignore-assertions -D SYNTHESIS -G COUNT=8 -G REQS=3 -G LINE_W=2 -G SET_W=1 -G BEAT_W=16 rtl/pkg/knp_pkg.sv build/equiv/M28/gate/knp_icache_mshr.sv --top knp_icache_mshr
prep -top knp_icache_mshr

[strategy sat]
use sat
depth 2
timeout 20

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
