+incdir+rtl
rtl/common/sm_modred.v
rtl/common/sm_modmul.v
rtl/common/sm_fifo.v
rtl/common/sm_ram_sp.v
rtl/common/sm_ram_1r1w.v
rtl/common/sm_ram_fifo.v
rtl/cmd/sm_cmd_tables.v
rtl/cmd/sm_cmd_ring.v
rtl/cmd/sm_cmd.v
rtl/dma/sm_dma_pool.v
rtl/dma/sm_dma_xtab.v
rtl/dma/sm_dma_gen.v
rtl/dma/sm_dma_arb.v
rtl/dma/sm_dma_rd.v
rtl/dma/sm_dma_wr.v
rtl/dma/sm_dma.v
rtl/spad/sm_spad_arb.v
rtl/spad/sm_spad_group.v
rtl/spad/sm_spad.v
-f rtl/ntt/sm_ntt.f
rtl/mac/sm_mac_port.v
rtl/mac/sm_mac_lane.v
rtl/mac/sm_mac_lanes.v
rtl/mac/sm_mac_acc.v
rtl/mac/sm_mac_red.v
rtl/mac/sm_mac_out.v
rtl/mac/sm_mac_core.v
rtl/mac/sm_mac.v
-f rtl/bconv/sm_bconv.f
rtl/seq/sm_seq_queue.v
rtl/seq/sm_seq_sb.v
rtl/seq/sm_seq_ready.v
rtl/seq/sm_seq_rom.v
rtl/seq/sm_seq_decode.v
rtl/seq/sm_seq_expand.v
rtl/seq/sm_seq_xfer.v
rtl/seq/sm_seq_retire.v
rtl/seq/sm_seq_issue.v
rtl/seq/sm_seq.v
rtl/top/sm_top.v
