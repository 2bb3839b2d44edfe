rtl/ntt/sm_ntt_geom.v
rtl/ntt/sm_ntt_addr.v
rtl/ntt/sm_ntt_butterfly.v
rtl/ntt/sm_ntt_twiddle.v
rtl/ntt/sm_ntt_datapath.v
rtl/ntt/sm_ntt_seed_decode.v
rtl/ntt/sm_ntt_seed_file.v
rtl/ntt/sm_ntt_seed.v
rtl/ntt/sm_ntt.v
