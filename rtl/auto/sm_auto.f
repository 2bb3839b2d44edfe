+incdir+rtl
rtl/common/sm_fifo.v
rtl/common/sm_ram_sp.v
rtl/auto/sm_auto_galois.v
rtl/auto/sm_auto.v
