`verilator_config

// macro stubs have no body, so their ports are neither driven nor read
lint_off -rule UNDRIVEN -file "*syn/knp_fakeram_stubs.sv"
lint_off -rule UNUSEDSIGNAL -file "*syn/knp_fakeram_stubs.sv"

// the stub file holds one declaration per asap7 macro
lint_off -rule DECLFILENAME -file "*syn/knp_fakeram_stubs.sv"

// the packages carry constants and fields for units that use only part of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/*.sv"
