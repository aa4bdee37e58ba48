rtl/ctl/oui_ctl.sv
