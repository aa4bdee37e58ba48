rtl/sqrd/oui_sqrd_pkg.sv
rtl/sqrd/oui_sqrd_mul.sv
rtl/sqrd/oui_sqrd_cmul.sv
rtl/sqrd/oui_sqrd_snr.sv
rtl/sqrd/oui_sqrd_newton.sv
rtl/sqrd/oui_sqrd_rsqrt.sv
rtl/sqrd/oui_sqrd_noise.sv
rtl/sqrd/oui_sqrd_single.sv
rtl/sqrd/oui_sqrd_norm.sv
rtl/sqrd/oui_sqrd_coef.sv
rtl/sqrd/oui_sqrd_step.sv
rtl/sqrd/oui_sqrd_store.sv
rtl/sqrd/oui_sqrd.sv
