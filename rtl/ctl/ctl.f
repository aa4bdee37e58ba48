rtl/ctl/oui_ctl_pkg.sv
rtl/ctl/oui_ctl_seq.sv
rtl/ctl/oui_ctl_hdr.sv
rtl/ctl/oui_ctl_llr_buf.sv
rtl/ctl/oui_ctl_regs.sv
rtl/ctl/oui_ctl.sv
