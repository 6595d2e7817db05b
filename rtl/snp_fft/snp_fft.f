+incdir+../include
-f ../common/common.f
snp_fft_twiddle.v
snp_fft_delay.v
snp_fft_bf.v
snp_fft_rotate.v
snp_fft_cp.v
snp_fft_derotate.v
snp_fft_sched.v
snp_fft_feed.v
snp_fft_out.v
snp_fft.v
