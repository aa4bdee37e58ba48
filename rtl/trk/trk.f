rtl/trk/oui_trk.sv
