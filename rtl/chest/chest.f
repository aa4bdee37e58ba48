rtl/chest/oui_ready_order_pkg.sv
rtl/chest/oui_chest_pkg.sv
rtl/chest/oui_chest_cordic.sv
rtl/chest/oui_chest_queue.sv
rtl/chest/oui_chest_update.sv
rtl/chest/oui_chest_noise.sv
rtl/chest/oui_chest_read.sv
rtl/chest/oui_chest.sv
