rtl/lib/oui_ram_1r1w.sv
rtl/lib/oui_ram_tile.sv
rtl/lib/oui_cmul.sv
rtl/lib/oui_cordic.sv
rtl/lib/oui_sincos.sv
rtl/lib/oui_fifo.sv
rtl/lib/oui_delay.sv
rtl/lib/oui_tone_beat_register.sv
