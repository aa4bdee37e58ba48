rtl/sqrd/oui_sqrd.sv
