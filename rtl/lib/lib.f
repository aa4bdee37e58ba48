rtl/lib/oui_ram_1r1w.sv
rtl/lib/oui_cmul.sv
