rtl/fft/oui_fft.sv
