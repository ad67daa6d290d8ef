rtl/frs_ram_macro.v
