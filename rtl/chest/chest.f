rtl/chest/oui_chest.sv
