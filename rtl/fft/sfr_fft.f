rtl/fft/sfr_fft_pkg.sv
rtl/fft/sfr_fft_delay.sv
rtl/fft/sfr_fft_twiddle_table.sv
rtl/fft/sfr_fft_twiddle_rom.sv
rtl/fft/sfr_fft_twiddle.sv
rtl/fft/sfr_fft_sdf.sv
rtl/fft/sfr_fft_cross.sv
rtl/fft/sfr_fft.sv
