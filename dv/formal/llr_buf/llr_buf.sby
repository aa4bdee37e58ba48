# LLR buffer proofs

[tasks]
prove_d4 prove
prove_d8 prove
prove_d6 prove
cover_d4

[options]
prove: mode prove
prove_d4: depth 12
prove_d8: depth 16
prove_d6: depth 14
cover_d4: mode cover
cover_d4: depth 24

[engines]
smtbmc yices

[script]
prove_d4: read_slang -D SYNTHESIS -D FORMAL -G DEPTH=4 oui_pkg.sv oui_ram_1r1w.sv oui_fifo.sv oui_ctl_llr_buf.sv oui_llr_buf_ref.sv oui_llr_buf_fv.sv --top oui_llr_buf_fv
prove_d6: read_slang -D SYNTHESIS -D FORMAL -G DEPTH=6 oui_pkg.sv oui_ram_1r1w.sv oui_fifo.sv oui_ctl_llr_buf.sv oui_llr_buf_ref.sv oui_llr_buf_fv.sv --top oui_llr_buf_fv
prove_d8: read_slang -D SYNTHESIS -D FORMAL -G DEPTH=8 oui_pkg.sv oui_ram_1r1w.sv oui_fifo.sv oui_ctl_llr_buf.sv oui_llr_buf_ref.sv oui_llr_buf_fv.sv --top oui_llr_buf_fv
cover_d4: read_slang -D SYNTHESIS -D FORMAL -G DEPTH=4 oui_pkg.sv oui_ram_1r1w.sv oui_fifo.sv oui_ctl_llr_buf.sv oui_llr_buf_ref.sv oui_llr_buf_fv.sv --top oui_llr_buf_fv
prep -top oui_llr_buf_fv

[files]
rtl/oui_pkg.sv
rtl/lib/oui_ram_1r1w.sv
rtl/lib/oui_fifo.sv
rtl/ctl/oui_ctl_llr_buf.sv
dv/formal/llr_buf/oui_llr_buf_ref.sv
dv/formal/llr_buf/oui_llr_buf_fv.sv
