rtl/fft/oui_fft_twiddle_pkg.sv
rtl/fft/oui_fft_pkg.sv
rtl/fft/oui_fft_in.sv
rtl/fft/oui_fft_expo.sv
rtl/fft/oui_fft_bf_ram.sv
rtl/fft/oui_fft_bf.sv
rtl/fft/oui_fft_twiddle.sv
rtl/fft/oui_fft_out.sv
rtl/fft/oui_fft_tbuf.sv
rtl/fft/oui_fft.sv
