# Tone buffer proofs

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 135

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL oui_pkg.sv oui_fft_pkg.sv oui_ram_1r1w.sv oui_fft_tbuf.sv oui_tbuf_ref.sv oui_tbuf_fv.sv --top oui_tbuf_fv
prep -top oui_tbuf_fv

[files]
rtl/oui_pkg.sv
rtl/fft/oui_fft_pkg.sv
rtl/lib/oui_ram_1r1w.sv
rtl/fft/oui_fft_tbuf.sv
dv/formal/tbuf/oui_tbuf_ref.sv
dv/formal/tbuf/oui_tbuf_fv.sv
