[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 20
prove: mode prove

[engines]
bmc: smtbmc bitwuzla
prove: abc pdr

[script]
read_slang -DSYNTHESIS --top fv_ctl_llr_buf oui_pkg.sv oui_ram_1r1w.sv oui_fifo.sv oui_ctl_llr_buf.sv fv_ctl_llr_buf.sv
prep -top fv_ctl_llr_buf
memory_map

[files]
rtl/oui_pkg.sv
rtl/lib/oui_ram_1r1w.sv
rtl/lib/oui_fifo.sv
rtl/ctl/oui_ctl_llr_buf.sv
dv/unit/ctl/fv_ctl_llr_buf.sv
