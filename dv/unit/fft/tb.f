rtl/pkg/pa_pkg.sv
rtl/if/pa_dump_if.sv
rtl/if/pa_bin_if.sv
rtl/if/pa_cell_if.sv
rtl/macros/fakeram7_256x256.sv
rtl/ram/pa_ram_sp.sv
rtl/fft/pa_fft_bf.sv
rtl/fft/pa_fft_twiddle.sv
rtl/fft/pa_fft_sdf.sv
rtl/fft/pa_fft_reader.sv
rtl/fft/pa_fft.sv
rtl/nc/pa_nc.sv
dv/sva/pa_fft_sva.sv
dv/sva/pa_nc_sva.sv
dv/unit/fft/tb_fft.sv
