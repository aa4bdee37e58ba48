# FIFO proofs

[tasks]
prove_d4 prove
prove_d3 prove
cover_d4

[options]
prove: mode prove
cover_d4: mode cover
cover_d4: depth 16

[engines]
prove: abc pdr
cover_d4: smtbmc yices

[script]
prove_d4: read_slang -D SYNTHESIS -D FORMAL -G DEPTH=4 -G WIDTH=8 oui_fifo.sv oui_fifo_ref.sv oui_fifo_fv.sv --top oui_fifo_fv
prove_d3: read_slang -D SYNTHESIS -D FORMAL -G DEPTH=3 -G WIDTH=8 oui_fifo.sv oui_fifo_ref.sv oui_fifo_fv.sv --top oui_fifo_fv
cover_d4: read_slang -D SYNTHESIS -D FORMAL -G DEPTH=4 -G WIDTH=8 oui_fifo.sv oui_fifo_ref.sv oui_fifo_fv.sv --top oui_fifo_fv
prep -top oui_fifo_fv

[files]
rtl/lib/oui_fifo.sv
dv/formal/fifo/oui_fifo_ref.sv
dv/formal/fifo/oui_fifo_fv.sv
