rtl/cmd/sm_cmd_chk.sv
rtl/dma/sm_dma_chk.sv
rtl/spad/sm_spad_chk.sv
rtl/ntt/sm_ntt_chk.sv
rtl/ntt/sm_ntt_pass_chk.sv
rtl/mac/sm_mac_port_chk.sv
rtl/mac/sm_mac_acc_chk.sv
rtl/mac/sm_mac_red_chk.sv
rtl/mac/sm_mac_core_chk.sv
rtl/mac/sm_mac_chk.sv
rtl/bconv/sm_bconv_chk.sv
rtl/seq/sm_seq_chk.sv
rtl/seq/sm_seq_order_chk.sv
rtl/cmd/sm_cmd_ring_model_chk.sv
rtl/cmd/sm_cmd_ring_chk.sv
rtl/common/sm_modred_chk.sv
rtl/common/sm_modred_top_chk.sv
rtl/common/sm_ram_1r1w_chk.sv
rtl/common/sm_ram_fifo_chk.sv
-f rtl/auto/sm_auto_chk.f
