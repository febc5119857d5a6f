rtl/lib/knp_ram_tile.sv
rtl/lib/knp_ram_macro.sv
syn/knp_fakeram_stubs.sv
