# Mutant 20, reset value of the NCO clear flag

# Start both designs from their own reset state, because the two differ only there. The
# sine table and the multiplier are unchanged, so they are compared as black boxes.
[gold]
read_slang -D SYNTHESIS gold/rtl/oui_pkg.sv gold/rtl/lib/oui_sincos.sv gold/rtl/lib/oui_cmul.sv gold/rtl/lib/oui_delay.sv gold/rtl/cfo/oui_cfo.sv --top oui_cfo --best-effort-hierarchy
prep -top oui_cfo
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w
blackbox oui_sincos* oui_cmul*
hierarchy -top oui_cfo

[gate]
read_slang -D SYNTHESIS gate/rtl/oui_pkg.sv gate/rtl/lib/oui_sincos.sv gate/rtl/lib/oui_cmul.sv gate/rtl/lib/oui_delay.sv gate/rtl/cfo/oui_cfo.sv --top oui_cfo --best-effort-hierarchy
prep -top oui_cfo
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w
blackbox oui_sincos* oui_cmul*
hierarchy -top oui_cfo

# Keep the clear flag and the step flag that qualifies it inside one partition, so the
# proof sees that the flag is read only after the step flag has left reset.
[match oui_cfo]
gold-nomatch clear_r
gate-nomatch clear_r
gold-nomatch step_r
gate-nomatch step_r

[strategy sby]
use sby
depth 3
engine smtbmc yices
