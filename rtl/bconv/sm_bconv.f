rtl/bconv/sm_scale_red.v
rtl/bconv/sm_bconv_pe.v
rtl/bconv/sm_bconv_array.v
rtl/bconv/sm_bconv_in.v
rtl/bconv/sm_scale.v
rtl/bconv/sm_bconv_feed.v
rtl/bconv/sm_bconv_wr.v
rtl/bconv/sm_bconv_ctl.v
rtl/bconv/sm_bconv_tiles.v
rtl/bconv/sm_bconv.v
