`verilator_config

// macro stubs have no body, so their ports are neither driven nor read
lint_off -rule UNDRIVEN -file "*syn/knp_fakeram_stubs.sv"
lint_off -rule UNUSEDSIGNAL -file "*syn/knp_fakeram_stubs.sv"

// the stub file holds one declaration per asap7 macro
lint_off -rule DECLFILENAME -file "*syn/knp_fakeram_stubs.sv"

// the packages carry constants and fields for units that use only part of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/*.sv"

// the queue depth is a parameter that takes the package constant's name and value, so that a
// proof can build a small queue from the same source
lint_off -rule VARHIDDEN -file "*rtl/bpu/knp_ftq.sv" -match "*'FTQ_DEPTH'*"
lint_off -rule VARHIDDEN -file "*rtl/bpu/knp_ftq.sv" -match "*'FTQ_IDX_W'*"
lint_off -rule VARHIDDEN -file "*rtl/bpu/knp_ftq_meta.sv" -match "*'FTQ_DEPTH'*"
lint_off -rule VARHIDDEN -file "*rtl/bpu/knp_ftq_meta.sv" -match "*'FTQ_IDX_W'*"
lint_off -rule VARHIDDEN -file "*rtl/bpu/knp_ftq_hist.sv" -match "*'FTQ_DEPTH'*"
lint_off -rule VARHIDDEN -file "*rtl/bpu/knp_ftq_hist.sv" -match "*'FTQ_IDX_W'*"
lint_off -rule VARHIDDEN -file "*rtl/bpu/knp_ftq_start.sv" -match "*'FTQ_DEPTH'*"
lint_off -rule VARHIDDEN -file "*rtl/bpu/knp_ftq_start.sv" -match "*'FTQ_IDX_W'*"
lint_off -rule VARHIDDEN -file "*rtl/bpu/knp_ftq_ckpt.sv" -match "*'FTQ_DEPTH'*"
lint_off -rule VARHIDDEN -file "*rtl/bpu/knp_ftq_commit.sv" -match "*'FTQ_DEPTH'*"
lint_off -rule VARHIDDEN -file "*rtl/bpu/knp_ftq_commit.sv" -match "*'FTQ_IDX_W'*"
lint_off -rule VARHIDDEN -file "*rtl/bpu/knp_ftq_ckpt.sv" -match "*'FTQ_IDX_W'*"
lint_off -rule VARHIDDEN -file "*rtl/bpu/knp_ftq_ptr.sv" -match "*'FTQ_DEPTH'*"
lint_off -rule VARHIDDEN -file "*rtl/bpu/knp_ftq_ptr.sv" -match "*'FTQ_IDX_W'*"
lint_off -rule VARHIDDEN -file "*rtl/bpu/knp_ftq_state.sv" -match "*'FTQ_DEPTH'*"
lint_off -rule VARHIDDEN -file "*rtl/bpu/knp_ftq_state.sv" -match "*'FTQ_IDX_W'*"
