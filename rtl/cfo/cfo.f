rtl/cfo/oui_cfo.sv
