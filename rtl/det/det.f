rtl/det/oui_det_pkg.sv
rtl/det/oui_det_wide_mul.sv
rtl/det/oui_det_ctrl.sv
rtl/det/oui_det_row.sv
rtl/det/oui_det_phase.sv
rtl/det/oui_det_rotate.sv
rtl/det/oui_det_levels.sv
rtl/det/oui_det_sic.sv
rtl/det/oui_det_axis.sv
rtl/det/oui_det_weight.sv
rtl/det/oui_det_error.sv
rtl/det/oui_det_out.sv
rtl/det/oui_det.sv
