rtl/det/oui_det.sv
