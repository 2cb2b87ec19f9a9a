// Layout build of wr_fft
-F ../../rtl/common.f
-F ../../rtl/wr_fft/wr_fft.f
