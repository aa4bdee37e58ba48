# Detector credit proofs

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL oui_pkg.sv oui_det_pkg.sv oui_det_ctrl.sv oui_credit_ref.sv oui_credit_fv.sv --top oui_credit_fv
prep -top oui_credit_fv

[files]
rtl/oui_pkg.sv
rtl/det/oui_det_pkg.sv
rtl/det/oui_det_ctrl.sv
dv/formal/credit/oui_credit_ref.sv
dv/formal/credit/oui_credit_fv.sv
