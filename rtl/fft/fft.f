+incdir+rtl/include
+incdir+rtl/fft
rtl/fft/fi_fft.v
rtl/fft/fi_fft_capture.v
rtl/fft/fi_fft_inbuf.v
rtl/fft/fi_fft_sdf.v
rtl/fft/fi_fft_stage.v
rtl/fft/fi_fft_delay.v
rtl/fft/fi_fft_twiddle.v
rtl/fft/fi_fft_twmul.v
rtl/fft/fi_fft_sincos.v
rtl/fft/fi_fft_output.v
rtl/fft/fi_fft_ring.v
rtl/fft/fi_fft_hdr.v
