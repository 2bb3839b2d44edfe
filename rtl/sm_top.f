+incdir+rtl
rtl/common/sm_modmul.v
rtl/common/sm_fifo.v
rtl/common/sm_ram_sp.v
rtl/cmd/sm_cmd.v
rtl/dma/sm_dma.v
rtl/spad/sm_spad.v
rtl/ntt/sm_ntt.v
rtl/mac/sm_mac.v
rtl/bconv/sm_bconv.v
rtl/seq/sm_seq.v
rtl/top/sm_top.v
